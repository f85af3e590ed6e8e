// idn_sched_tb_pkg: classes of the die scheduler unit test.
package idn_sched_tb_pkg;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH;
  // Largest read reservation: two planes of a full page.
  localparam int unsigned MAX_RD = CFG.PLANES * (CFG.PAGE_BYTES / CFG.SECTOR_BYTES);
  // Longest times of the models (sched_chan, sched_mem), in cycles: a program's and an
  // erase's array time, a program fetch (data ready after acceptance), and the channel
  // time of one operation (builder, output register back-pressure, event queue).
  localparam int unsigned PROG_MAX = 3000;
  localparam int unsigned ERASE_MAX = 4500;
  localparam int unsigned FETCH_MAX = 150;
  localparam int unsigned CH_OP = 100;
  // Copyback models (sched_rec, sched_mem, sched_chan): a read's array and data output
  // time, a set features, the recovery model's decode latency after a read attempt ends, the
  // DMA model's re-encode latency, and the attempts a copyback's read may take (the first
  // read and up to three retries).
  localparam int unsigned READ_MAX = 240;
  localparam int unsigned SETF_MAX = 50;
  localparam int unsigned DEC_MAX = 100;
  localparam int unsigned REENC_MAX = 300;
  localparam int unsigned CB_ATT = 4;
  // One attempt of a copyback's read: set features, the re-read and their channel times,
  // then the decode latency.
  localparam int unsigned T_ATT = SETF_MAX + READ_MAX + 2 * CH_OP + DEC_MAX;
  // Cycles a queue entry may wait while its channel is healthy (the scheduler's liveness
  // assertion), derived from the configuration and the models:
  // - Ahead of an entry: programs reserve in command order, and an entry of a die waits for
  //   the older programs of its die (block order, die-wide operations), so at most the
  //   entries queued when it arrives go first: NUM_DIES * DIE_Q_DEPTH (the front end's
  //   credits; entries in flight already hold their slots). Later commands are behind it.
  // - Per program ahead one grant: the lowest program quota of any test is one two-plane
  //   page (MAX_RD slots), so one program may hold the whole quota, from its grant to its
  //   OP_DONE (the pool model frees it then): its fetch, the wait for its die (at most the
  //   erase running there), its array time and the channel time. A copyback holds its slots
  //   longer, from its grant to its program's OP_DONE: the source die's wait (an erase), its
  //   attempts, the re-encode, the destination die's wait (an erase), the program's array
  //   time and the channel time; the longer of the two is counted per grant.
  // - Then its own die: the die's other entries (DIE_Q_DEPTH + SCH_INFL) one after the
  //   other, each at most an erase and the channel time (a copyback read's attempts take
  //   less: CB_ATT * T_ATT).
  // Datacenter: 256 * 14,760 + 12 * 4,600 = 3,833,760 cycles; boot: 32 * 14,760 + 55,200 =
  // 527,520. The cycle watchdog is raised above the bound (sched_cfg), so a stall fires this
  // assertion first.
  localparam int unsigned T_GRANT_PG = FETCH_MAX + ERASE_MAX + PROG_MAX + CH_OP;
  localparam int unsigned T_GRANT_CB = ERASE_MAX + CB_ATT * T_ATT + REENC_MAX + ERASE_MAX +
      PROG_MAX + CH_OP;
  localparam int unsigned T_GRANT = (T_GRANT_CB > T_GRANT_PG) ? T_GRANT_CB : T_GRANT_PG;
  localparam int unsigned T_OWN = (CFG.DIE_Q_DEPTH + idn_sched_pkg::SCH_INFL) * (ERASE_MAX + CH_OP);
  localparam int unsigned LIVE_BOUND = NUM_DIES * CFG.DIE_Q_DEPTH * T_GRANT + T_OWN;
  // Cycles a copyback program entry may stay in CB_WAIT (from its copyback's grant to the
  // outcome on cb_i) while the source channel is healthy. The read entry is eligible at the
  // grant (copyback chapter, Reservation), so it waits only for its die: each other entry of
  // the die once (DIE_Q_DEPTH + SCH_INFL), at most an erase and the channel time or a read's
  // whole attempt sequence (a copyback read does not suspend, and the die's earlier retry
  // requests run first); then its own attempts (CB_ATT * T_ATT). Twice that, for the
  // re-runs after channel resets of other dies' operations and the suspend windows of host
  // reads: 2 * 12 * (4,600 + 2,360) = 167,040 cycles in both configurations.
  localparam int unsigned CB_BOUND = 2 * (CFG.DIE_Q_DEPTH + idn_sched_pkg::SCH_INFL) *
      (ERASE_MAX + CH_OP + CB_ATT * T_ATT);
  typedef class sched_rtdir;
  typedef class sched_mw;
  typedef class sched_cbdir;
  `include "sched_cfg.svh"
  `include "sched_sb.svh"
  `include "sched_mem.svh"
  `include "sched_chan.svh"
  `include "sched_fe.svh"
  `include "sched_rec.svh"
  `include "sched_test.svh"
  `include "sched_rtdir.svh"
  `include "sched_mw.svh"
  `include "sched_cbdir.svh"
endpackage

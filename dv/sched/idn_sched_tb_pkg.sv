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
  // Cycles a queue entry may wait while its channel is healthy (the scheduler's liveness
  // assertion), derived from the configuration and the models:
  // - Ahead of an entry: programs reserve in command order, and an entry of a die waits for
  //   the older programs of its die (block order, die-wide operations), so at most the
  //   entries queued when it arrives go first: NUM_DIES * DIE_Q_DEPTH (the front end's
  //   credits; entries in flight already hold their slots). Later commands are behind it.
  // - Per program ahead one grant: the lowest program quota of any test is one two-plane
  //   page (MAX_RD slots), so one program may hold the whole quota, from its grant to its
  //   OP_DONE (the pool model frees it then): its fetch, the wait for its die (at most the
  //   erase running there), its array time and the channel time.
  // - Then its own die: the die's other entries (DIE_Q_DEPTH + SCH_INFL) one after the
  //   other, each at most an erase and the channel time.
  // Datacenter: 256 * 7,750 + 12 * 4,600 = 2,039,200 cycles; boot: 32 * 7,750 + 55,200 =
  // 303,200. The quota test measures about one grant per 1,000 cycles; the bound is below
  // the cycle watchdog (3,000,000), so a stall fires this assertion first.
  localparam int unsigned T_GRANT = FETCH_MAX + ERASE_MAX + PROG_MAX + CH_OP;
  localparam int unsigned T_OWN = (CFG.DIE_Q_DEPTH + idn_sched_pkg::SCH_INFL) * (ERASE_MAX + CH_OP);
  localparam int unsigned LIVE_BOUND = NUM_DIES * CFG.DIE_Q_DEPTH * T_GRANT + T_OWN;
  typedef class sched_rtdir;
  typedef class sched_mw;
  `include "sched_cfg.svh"
  `include "sched_sb.svh"
  `include "sched_mem.svh"
  `include "sched_chan.svh"
  `include "sched_fe.svh"
  `include "sched_rec.svh"
  `include "sched_test.svh"
  `include "sched_rtdir.svh"
  `include "sched_mw.svh"
endpackage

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
  // rule, Die scheduler chapter, Liveness), derived per kind of test from the configuration,
  // the models and the program choice (Die scheduler chapter, Reservations):
  // - A die offers only its oldest queued program, and an offering die is taken within
  //   FAIR_EVERY * NUM_DIES program takes (every FAIR_EVERY-th head is chosen round-robin
  //   over all offering dies). An entry waits for the older programs of its die (program
  //   order, block order, die-wide operations), at most the DIE_Q_DEPTH queued ones including
  //   itself, so at most DIE_Q_DEPTH * FAIR_EVERY * NUM_DIES grants go before it. With
  //   copybacks the program order of a die also holds copyback read entries, granted with
  //   their program entry in the destination die's order, so the entries waited for run
  //   across dies: at most every older command (NUM_TAGS, or the queue entries of all dies if
  //   fewer), each within FAIR_EVERY * NUM_DIES takes of the one it waits for, and one more
  //   for each: the program its die may offer past a copyback that heads its program order in
  //   the two cycles its wait flag lags (Die scheduler chapter, Reservations).
  // - Per grant: a program holds its slots from its grant to its OP_DONE (the pool model frees
  //   them then): its fetch, the wait for its die (at most the erase running there), its array
  //   time and the channel time. A copyback holds its slots longer, from its grant to its
  //   program's OP_DONE: the source die's wait (an erase), its attempts, the re-encode, the
  //   destination die's wait, the program's array time and the channel time (copyback tests:
  //   the longer of the two). Grants wait for the program room only: with a quota of q slots
  //   at least q / MAX_RD programs hold slots at once (the quota in force, at most
  //   BUF_SECTORS - MAX_RD), so the grants take ceil(grants / (q / MAX_RD)) grant times; the
  //   tests without the pool model grant without waiting for slots and are bounded alike.
  // - Then its own die: the die's other entries (DIE_Q_DEPTH + SCH_INFL) one after the other,
  //   before each of them and itself the programs that overtake a waiting erase or die-wide
  //   operation (at most PGO_MAX), and before each of those operations the reads that
  //   overtake a ready operation that is no read (at most OVT_MAX, Die scheduler chapter,
  //   Dispatch, rule 5), each at most an erase and the channel time (a copyback read's
  //   attempts take less). The reads of a suspend window (four per suspend, susp_max = 2 in
  //   the bench) are fewer than OVT_MAX.
  // The read reservations an entry may wait for are not counted: their slots drain within a
  // read's data output (as in the chapter's argument). The RTL's own assertion is built with
  // the largest bound of the configuration (LIVE_BOUND_MAX: copybacks at the lowest quota);
  // the bench checks every entry against the bound of its test (tb_idn_sched, live_bound).
  localparam int unsigned FAIR_EVERY = 16;
  localparam int unsigned T_TAKE = FAIR_EVERY * NUM_DIES;
  localparam int unsigned N_OLD = (CFG.NUM_TAGS < NUM_DIES * CFG.DIE_Q_DEPTH) ? CFG.NUM_TAGS :
      NUM_DIES * CFG.DIE_Q_DEPTH;
  localparam int unsigned T_GRANT_PG = FETCH_MAX + ERASE_MAX + PROG_MAX + CH_OP;
  localparam int unsigned T_GRANT_CB = ERASE_MAX + CB_ATT * T_ATT + REENC_MAX + ERASE_MAX +
      PROG_MAX + CH_OP;
  localparam int unsigned OVT_MAX = 10;  // SCH_RD_OVT (eight) and two
  localparam int unsigned PGO_MAX = 6;  // SCH_PG_OVT (four) and two
  localparam int unsigned T_OWN = (CFG.DIE_Q_DEPTH + idn_sched_pkg::SCH_INFL) * (1 + PGO_MAX) *
      (1 + OVT_MAX) * (ERASE_MAX + CH_OP);

  // The bound of a test: with or without copybacks, at a program quota register value.
  function automatic longint unsigned live_bound(bit cb, int unsigned quota);
    longint unsigned q = (quota < CFG.BUF_SECTORS - MAX_RD) ? quota : CFG.BUF_SECTORS - MAX_RD;
    longint unsigned k = (q / MAX_RD > 0) ? q / MAX_RD : 1;
    longint unsigned g = cb ? N_OLD * (T_TAKE + 1) : CFG.DIE_Q_DEPTH * T_TAKE;
    longint unsigned t = (cb && (T_GRANT_CB > T_GRANT_PG)) ? T_GRANT_CB : T_GRANT_PG;
    return ((g + k - 1) / k) * t + T_OWN;
  endfunction
  // Datacenter: 35,994,400 cycles without copybacks at a quota of one two-plane page,
  // 9,543,650 at the default quota (half the buffer), 1,942,651,680 with copybacks at one
  // page and 327,317,280 at the default quota; boot (default quota one page): 8,218,400 and
  // 19,600,800.
  localparam longint unsigned LIVE_BOUND_L = live_bound(1'b1, MAX_RD);
  localparam int unsigned LIVE_BOUND_MAX = 32'(LIVE_BOUND_L);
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
  typedef class sched_hot;
  typedef class sched_rsv;
  typedef class sched_cbdir;
  typedef class sched_pgstarve;
  typedef class sched_erstarve;
  `include "sched_cfg.svh"
  `include "sched_sb.svh"
  `include "sched_mem.svh"
  `include "sched_chan.svh"
  `include "sched_fe.svh"
  `include "sched_rec.svh"
  `include "sched_test.svh"
  `include "sched_rtdir.svh"
  `include "sched_mw.svh"
  `include "sched_hot.svh"
  `include "sched_rsv.svh"
  `include "sched_cbdir.svh"
  `include "sched_pgstarve.svh"
  `include "sched_erstarve.svh"
endpackage

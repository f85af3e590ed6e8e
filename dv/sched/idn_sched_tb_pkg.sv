// idn_sched_tb_pkg: classes of the die scheduler unit test.
package idn_sched_tb_pkg;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH;
  // Cycles a queue entry may wait while its channel is healthy (the scheduler's liveness
  // assertion): programs take up to 3,000 cycles and erases 4,500 in the channel model, a
  // die queue holds eight commands, and suspends and retry sequences add to the wait.
  localparam int unsigned LIVE_BOUND = 100000;
  // Largest read reservation: two planes of a full page.
  localparam int unsigned MAX_RD = CFG.PLANES * (CFG.PAGE_BYTES / CFG.SECTOR_BYTES);
  `include "sched_cfg.svh"
  `include "sched_sb.svh"
  `include "sched_mem.svh"
  `include "sched_chan.svh"
  `include "sched_fe.svh"
  `include "sched_rec.svh"
  `include "sched_test.svh"
endpackage

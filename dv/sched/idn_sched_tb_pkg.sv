// idn_sched_tb_pkg: classes of the die scheduler unit test.
package idn_sched_tb_pkg;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH;
  `include "sched_cfg.svh"
  `include "sched_sb.svh"
  `include "sched_chan.svh"
  `include "sched_mem.svh"
  `include "sched_fe.svh"
  `include "sched_rec.svh"
  `include "sched_test.svh"
endpackage

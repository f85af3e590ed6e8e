// idn_chan_tb_pkg: channel testbench classes (one per included file): the buffer,
// next-slot, free and decode-job models, the operation record, the environment, the test
// base and the tests. Builds on the NAND models of idn_nand_pkg.
package idn_chan_tb_pkg;
  import idn_pkg::*;
  import idn_nand_pkg::*;

  `include "idn_chan_buf_model.svh"
  `include "idn_chan_nxt_model.svh"
  `include "idn_chan_free_sink.svh"
  `include "idn_chan_dec_sink.svh"
  `include "idn_chan_op_rec.svh"
  `include "idn_chan_env.svh"
  `include "idn_chan_test.svh"
  `include "idn_chan_test_read.svh"
  `include "idn_chan_test_read_2plane.svh"
  `include "idn_chan_test_prog.svh"
  `include "idn_chan_test_prog_2plane.svh"
  `include "idn_chan_test_prog_mask.svh"
  `include "idn_chan_test_erase.svh"
  `include "idn_chan_test_reset.svh"
  `include "idn_chan_test_read_id.svh"
  `include "idn_chan_test_features.svh"
  `include "idn_chan_test_status.svh"
  `include "idn_chan_test_status_fail.svh"
  `include "idn_chan_test_timeout.svh"
  `include "idn_chan_test_sector_mask.svh"
  `include "idn_chan_test_scrambler.svh"
  `include "idn_chan_test_credits.svh"
  `include "idn_chan_test_read_retry.svh"
  `include "idn_chan_test_raw.svh"
  `include "idn_chan_test_abort.svh"
  `include "idn_chan_test_dq_busy.svh"
  `include "idn_chan_test_cache.svh"
  `include "idn_chan_test_suspend.svh"
  `include "idn_chan_test_random.svh"
  `include "idn_chan_test_reset_traffic.svh"
  `include "idn_chan_test_timing_max.svh"
  `include "idn_chan_test_prog_holes.svh"
  `include "idn_chan_test_cache_prog_pipe.svh"
  `include "idn_chan_test_cache_read_pipe.svh"
  `include "idn_chan_test_cache_fail.svh"
endpackage

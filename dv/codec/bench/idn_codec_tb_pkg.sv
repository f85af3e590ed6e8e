// idn_codec_tb_pkg: the codec bench classes (one per included file): the job record, the
// lane probe, the scoreboard, the buffer model, the job drivers, the result sink, the
// environment, the test base and the tests. Expected values come from the galois vectors and
// idn_ref_pkg.
package idn_codec_tb_pkg;
  import idn_pkg::*;
  import idn_codec_tb_types_pkg::*;

  typedef class idn_codec_sb;

  `include "idn_codec_job.svh"
  `include "idn_codec_lane_probe.svh"
  `include "idn_codec_buf_model.svh"
  `include "idn_codec_sb.svh"
  `include "idn_codec_dec_driver.svh"
  `include "idn_codec_enc_driver.svh"
  `include "idn_codec_res_sink.svh"
  `include "idn_codec_env.svh"
  `include "idn_codec_test.svh"
  `include "idn_codec_test_vectors.svh"
  `include "idn_codec_test_random.svh"
  `include "idn_codec_test_tswitch.svh"
  `include "idn_codec_test_abort.svh"
  `include "idn_codec_test_reset.svh"
  `include "idn_codec_test_reset_offer.svh"
  `include "idn_codec_test_latency.svh"
  `include "idn_codec_test_tput.svh"
  `include "idn_codec_test_unc_roots.svh"
  `include "idn_codec_test_ooo.svh"
  `include "idn_codec_test_switch.svh"
endpackage

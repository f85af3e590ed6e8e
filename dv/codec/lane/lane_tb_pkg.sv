// lane_tb_pkg: classes of the codec lane testbench.
package lane_tb_pkg;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `include "lane_case.svh"
  `include "lane_vec_reader.svh"
  `include "lane_buf_model.svh"
  `include "lane_test.svh"
endpackage

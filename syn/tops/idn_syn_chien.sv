// idn_syn_chien: synthesis top of one Chien search engine (idn_chien).
// Function: idn_chien with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_chien (wiring only).
module idn_syn_chien
  import idn_syn_pkg::*;
#(
    localparam int unsigned ZB_W = (CFG.LANE_W > 8) ? $clog2(CFG.LANE_W / 8) : 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Reversed locator of one sector (deg <= t)
    input  loc_job_t                                  loc_i,
    input  logic                                      loc_valid_i,
    output logic                                      loc_ready_o,
    // Error blocks, from block B-1 down to block 0
    output err_blk_t                                  blk_o,
    output logic                                      blk_last_o,
    output logic                           [ZB_W-1:0] blk_zb_o,
    output logic                                      blk_valid_o,
    input  logic                                      blk_ready_i,
    // Root count and context, after the sector's last block
    output idn_codec_pkg::idn_chien_done_t            done_o,
    output logic                                      done_valid_o,
    input  logic                                      done_ready_i
);

  idn_chien #(
      .CFG      (CFG),
      .loc_job_t(loc_job_t),
      .err_blk_t(err_blk_t)
  ) u_unit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .loc_i       (loc_i),
      .loc_valid_i (loc_valid_i),
      .loc_ready_o (loc_ready_o),
      .blk_o       (blk_o),
      .blk_last_o  (blk_last_o),
      .blk_zb_o    (blk_zb_o),
      .blk_valid_o (blk_valid_o),
      .blk_ready_i (blk_ready_i),
      .done_o      (done_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i)
  );

endmodule

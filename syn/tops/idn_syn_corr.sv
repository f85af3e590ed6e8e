// idn_syn_corr: synthesis top of the correction and check unit (idn_corr).
// Function: idn_corr with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_corr (wiring only).
module idn_syn_corr
  import idn_syn_pkg::*;
#(
    localparam int unsigned NE   = CFG.NUM_LANES,
    localparam int unsigned ZB_W = (CFG.LANE_W > 8) ? $clog2(CFG.LANE_W / 8) : 1
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // Error blocks of the Chien engines, block B-1 down to block 0
    input  err_blk_t                       [             NE-1:0]           blk_i,
    input  logic                           [             NE-1:0]           blk_last_i,
    input  logic                           [             NE-1:0][ZB_W-1:0] blk_zb_i,
    input  logic                           [             NE-1:0]           blk_valid_i,
    output logic                           [             NE-1:0]           blk_ready_o,
    // Root counts, after each sector's last block
    input  idn_codec_pkg::idn_chien_done_t [             NE-1:0]           done_i,
    input  logic                           [             NE-1:0]           done_valid_i,
    output logic                           [             NE-1:0]           done_ready_o,
    // Slots of aborted jobs
    input  logic                           [CFG.BUF_SECTORS-1:0]           kill_i,
    // Buffer client port
    output buf_req_t                                                       buf_req_o,
    output logic                                                           buf_req_valid_o,
    input  logic                                                           buf_req_ready_i,
    input  buf_rsp_t                                                       buf_rsp_i,
    input  logic                                                           buf_rsp_valid_i,
    // Sector results
    output idn_pkg::idn_sec_res_t                                          res_o,
    output logic                                                           res_valid_o,
    input  logic                                                           res_ready_i
);

  idn_corr #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .err_blk_t(err_blk_t)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .blk_i          (blk_i),
      .blk_last_i     (blk_last_i),
      .blk_zb_i       (blk_zb_i),
      .blk_valid_i    (blk_valid_i),
      .blk_ready_o    (blk_ready_o),
      .done_i         (done_i),
      .done_valid_i   (done_valid_i),
      .done_ready_o   (done_ready_o),
      .kill_i         (kill_i),
      .buf_req_o      (buf_req_o),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_rsp_i      (buf_rsp_i),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .res_o          (res_o),
      .res_valid_o    (res_valid_o),
      .res_ready_i    (res_ready_i)
  );

endmodule

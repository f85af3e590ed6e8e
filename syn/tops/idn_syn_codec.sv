// idn_syn_codec: synthesis and layout top of the BCH codec (idn_codec).
// Function: idn_codec with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_codec (wiring only).
module idn_syn_codec
  import idn_syn_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Jobs
    input  idn_pkg::idn_dec_job_t  [ CFG.NUM_CH-1:0] dec_job_i,
    input  logic                   [ CFG.NUM_CH-1:0] dec_job_valid_i,
    output logic                   [ CFG.NUM_CH-1:0] dec_job_ready_o,
    input  idn_pkg::idn_enc_job_t                    enc_job_i,
    input  logic                                     enc_job_valid_i,
    output logic                                     enc_job_ready_o,
    // Buffer client ports: lanes, then the correction unit
    output buf_req_t               [CFG.NUM_LANES:0] buf_req_o,
    output logic                   [CFG.NUM_LANES:0] buf_req_valid_o,
    input  logic                   [CFG.NUM_LANES:0] buf_req_ready_i,
    input  buf_rsp_t               [CFG.NUM_LANES:0] buf_rsp_i,
    input  logic                   [CFG.NUM_LANES:0] buf_rsp_valid_i,
    // Results
    output idn_pkg::idn_sec_res_t                    sec_res_o,
    output logic                                     sec_res_valid_o,
    input  logic                                     sec_res_ready_i,
    output idn_pkg::idn_enc_done_t                   enc_done_o,
    output logic                                     enc_done_valid_o,
    input  logic                                     enc_done_ready_i,
    // Control
    input  idn_pkg::idn_ctl_t                        ctl_i,
    input  logic                                     abort_valid_i,
    input  idn_pkg::idn_tag_t                        abort_tag_i
);

  idn_codec #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .syn_job_t(syn_job_t),
      .loc_job_t(loc_job_t),
      .err_blk_t(err_blk_t)
  ) u_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_job_i       (dec_job_i),
      .dec_job_valid_i (dec_job_valid_i),
      .dec_job_ready_o (dec_job_ready_o),
      .enc_job_i       (enc_job_i),
      .enc_job_valid_i (enc_job_valid_i),
      .enc_job_ready_o (enc_job_ready_o),
      .buf_req_o       (buf_req_o),
      .buf_req_valid_o (buf_req_valid_o),
      .buf_req_ready_i (buf_req_ready_i),
      .buf_rsp_i       (buf_rsp_i),
      .buf_rsp_valid_i (buf_rsp_valid_i),
      .sec_res_o       (sec_res_o),
      .sec_res_valid_o (sec_res_valid_o),
      .sec_res_ready_i (sec_res_ready_i),
      .enc_done_o      (enc_done_o),
      .enc_done_valid_o(enc_done_valid_o),
      .enc_done_ready_i(enc_done_ready_i),
      .ctl_i           (ctl_i),
      .abort_valid_i   (abort_valid_i),
      .abort_tag_i     (abort_tag_i)
  );

endmodule

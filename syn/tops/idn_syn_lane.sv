// idn_syn_lane: synthesis top of one codec lane (idn_lane).
// Function: idn_lane with the struct types of idn_syn_pkg on its ports, port for port.
// Latency, handshakes: those of idn_lane (wiring only).
module idn_syn_lane
  import idn_syn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Job in: one sector, encode or decode
    input  idn_codec_pkg::idn_lane_job_t job_i,
    input  logic                         job_valid_i,
    output logic                         job_ready_o,
    // Buffer client port
    output buf_req_t                     buf_req_o,
    output logic                         buf_req_valid_o,
    input  logic                         buf_req_ready_i,
    input  buf_rsp_t                     buf_rsp_i,
    input  logic                         buf_rsp_valid_i,
    // Decode result
    output syn_job_t                     syn_o,
    output logic                         syn_valid_o,
    input  logic                         syn_ready_i,
    // Encode result
    output idn_pkg::idn_enc_done_t       enc_done_o,
    output logic                         enc_done_valid_o,
    input  logic                         enc_done_ready_i,
    // The unit's remaining ports, as in its header
    output logic                         idle_o,
    output logic                         ahead_o,
    output logic                         deep_o
);

  idn_lane #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .syn_job_t(syn_job_t)
  ) u_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job_i),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .buf_req_o       (buf_req_o),
      .buf_req_valid_o (buf_req_valid_o),
      .buf_req_ready_i (buf_req_ready_i),
      .buf_rsp_i       (buf_rsp_i),
      .buf_rsp_valid_i (buf_rsp_valid_i),
      .syn_o           (syn_o),
      .syn_valid_o     (syn_valid_o),
      .syn_ready_i     (syn_ready_i),
      .enc_done_o      (enc_done_o),
      .enc_done_valid_o(enc_done_valid_o),
      .enc_done_ready_i(enc_done_ready_i),
      .idle_o          (idle_o),
      .ahead_o         (ahead_o),
      .deep_o          (deep_o)
  );

endmodule

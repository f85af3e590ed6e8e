// idn_syn_codec_disp: synthesis top of the codec's dispatch (idn_codec_disp).
// Function: idn_codec_disp with the configuration of idn_syn_pkg (selected by IDN_CFG), port
//   for port.
// Latency, handshakes: those of idn_codec_disp (wiring only).
module idn_syn_codec_disp
  import idn_syn_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // Decode jobs from the channels, encode jobs from the DMA
    input  idn_pkg::idn_dec_job_t        [         CFG.NUM_CH-1:0] dec_job_i,
    input  logic                         [         CFG.NUM_CH-1:0] dec_job_valid_i,
    output logic                         [         CFG.NUM_CH-1:0] dec_job_ready_o,
    input  idn_pkg::idn_enc_job_t                                  enc_job_i,
    input  logic                                                   enc_job_valid_i,
    output logic                                                   enc_job_ready_o,
    // Erased threshold and slots holding a job
    input  logic                         [idn_pkg::IDN_ZCNT_W-1:0] erased_thresh_i,
    input  logic                         [    CFG.BUF_SECTORS-1:0] busy_i,
    // Lanes: job bus, valid per lane, stream state, result pulses
    output idn_codec_pkg::idn_lane_job_t                           lane_job_o,
    output logic                         [      CFG.NUM_LANES-1:0] lane_job_valid_o,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_job_ready_i,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_idle_i,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_ahead_i,
    input  logic                         [      CFG.NUM_LANES-1:0] lane_ret_i,
    // Raw and erased results
    output idn_pkg::idn_sec_res_t                                  sc_res_o,
    output logic                                                   sc_valid_o,
    input  logic                                                   sc_ready_i,
    // Accepted job (slot tracking)
    output logic                                                   acc_valid_o,
    output idn_pkg::idn_slot_t                                     acc_slot_o,
    output idn_pkg::idn_tag_t                                      acc_tag_o,
    // The unit's remaining ports, as in its header
    input  logic                         [      CFG.NUM_LANES-1:0] lane_deep_i
);

  idn_codec_disp #(
      .CFG(CFG)
  ) u_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_job_i       (dec_job_i),
      .dec_job_valid_i (dec_job_valid_i),
      .dec_job_ready_o (dec_job_ready_o),
      .enc_job_i       (enc_job_i),
      .enc_job_valid_i (enc_job_valid_i),
      .enc_job_ready_o (enc_job_ready_o),
      .erased_thresh_i (erased_thresh_i),
      .busy_i          (busy_i),
      .lane_job_o      (lane_job_o),
      .lane_job_valid_o(lane_job_valid_o),
      .lane_job_ready_i(lane_job_ready_i),
      .lane_idle_i     (lane_idle_i),
      .lane_ahead_i    (lane_ahead_i),
      .lane_ret_i      (lane_ret_i),
      .sc_res_o        (sc_res_o),
      .sc_valid_o      (sc_valid_o),
      .sc_ready_i      (sc_ready_i),
      .acc_valid_o     (acc_valid_o),
      .acc_slot_o      (acc_slot_o),
      .acc_tag_o       (acc_tag_o),
      .lane_deep_i     (lane_deep_i)
  );

endmodule

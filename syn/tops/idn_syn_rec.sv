// idn_syn_rec: synthesis top of the recovery engine (idn_rec).
// Function: idn_rec with the configuration of idn_syn_pkg (selected by IDN_CFG), port for
//   port; the datacenter run of make synth takes idn_rec directly (its default CFG).
// Latency, handshakes: those of idn_rec (wiring only).
module idn_syn_rec
  import idn_syn_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Command snoop
    input  idn_pkg::idn_cmd_t                         cmd_i,
    input  logic                                      cmd_valid_i,
    // Decode-job landings of the channels
    input  idn_pkg::idn_dec_job_t    [CFG.NUM_CH-1:0] dec_job_i,
    input  logic                     [CFG.NUM_CH-1:0] dec_land_i,
    // Codec sector results
    input  idn_pkg::idn_sec_res_t                     sec_res_i,
    input  logic                                      sec_res_valid_i,
    output logic                                      sec_res_ready_o,
    // Scheduler events
    input  idn_pkg::idn_op_ev_t                       ev_i,
    input  logic                                      ev_valid_i,
    output logic                                      ev_ready_o,
    // DMA events
    input  idn_pkg::idn_dma_ev_t                      dma_ev_i,
    input  logic                                      dma_ev_valid_i,
    output logic                                      dma_ev_ready_o,
    // Deliveries to the DMA
    output idn_pkg::idn_deliver_t                     deliver_o,
    output logic                                      deliver_valid_o,
    input  logic                                      deliver_ready_i,
    // Slot frees to the buffer manager
    output idn_pkg::idn_free_req_t                    free_o,
    output logic                                      free_valid_o,
    input  logic                                      free_ready_i,
    // Retry requests to the scheduler
    output idn_pkg::idn_retry_req_t                   retry_o,
    output logic                                      retry_valid_o,
    input  logic                                      retry_ready_i,
    // Completions to the front end
    output idn_pkg::idn_cpl_req_t                     cpl_req_o,
    output logic                                      cpl_req_valid_o,
    input  logic                                      cpl_req_ready_i,
    // Error log events
    output idn_pkg::idn_err_ev_t                      err_ev_o,
    output logic                                      err_ev_valid_o,
    // Control
    input  idn_pkg::idn_ctl_t                         ctl_i,
    input  logic                                      abort_valid_i,
    input  idn_pkg::idn_tag_t                         abort_tag_i,
    // The unit's remaining ports, as in its header
    input  logic                                      cb_ready_i,
    output idn_pkg::idn_cb_done_t                     cb_o,
    output logic                                      cb_valid_o,
    output idn_pkg::idn_xor_poison_t                  xpoison_o,
    output logic                                      xpoison_valid_o
);

  idn_rec #(
      .CFG(CFG)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_i          (cmd_i),
      .cmd_valid_i    (cmd_valid_i),
      .dec_job_i      (dec_job_i),
      .dec_land_i     (dec_land_i),
      .sec_res_i      (sec_res_i),
      .sec_res_valid_i(sec_res_valid_i),
      .sec_res_ready_o(sec_res_ready_o),
      .ev_i           (ev_i),
      .ev_valid_i     (ev_valid_i),
      .ev_ready_o     (ev_ready_o),
      .dma_ev_i       (dma_ev_i),
      .dma_ev_valid_i (dma_ev_valid_i),
      .dma_ev_ready_o (dma_ev_ready_o),
      .deliver_o      (deliver_o),
      .deliver_valid_o(deliver_valid_o),
      .deliver_ready_i(deliver_ready_i),
      .free_o         (free_o),
      .free_valid_o   (free_valid_o),
      .free_ready_i   (free_ready_i),
      .retry_o        (retry_o),
      .retry_valid_o  (retry_valid_o),
      .retry_ready_i  (retry_ready_i),
      .cpl_req_o      (cpl_req_o),
      .cpl_req_valid_o(cpl_req_valid_o),
      .cpl_req_ready_i(cpl_req_ready_i),
      .err_ev_o       (err_ev_o),
      .err_ev_valid_o (err_ev_valid_o),
      .ctl_i          (ctl_i),
      .abort_valid_i  (abort_valid_i),
      .abort_tag_i    (abort_tag_i),
      .cb_ready_i     (cb_ready_i),
      .cb_o           (cb_o),
      .cb_valid_o     (cb_valid_o),
      .xpoison_o      (xpoison_o),
      .xpoison_valid_o(xpoison_valid_o)
  );

endmodule

// idn_syn_chan: synthesis top of one NAND channel (idn_chan: sequencer and PHY adapter).
// Function: idn_chan of channel 0 with the struct types of idn_syn_pkg on its ports, port
//   for port. Every channel is the same logic apart from its index.
// Latency, handshakes: those of idn_chan (wiring only).
module idn_syn_chan
  import idn_syn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // Operations from the die scheduler and events back
    input idn_pkg::idn_op_t op_i,
    input logic op_valid_i,
    output logic op_ready_o,
    output logic [CFG.DIES_PER_CH-1:0] die_room_o,  // per die: pending register free
    output idn_pkg::idn_op_ev_t op_ev_o,
    output logic op_ev_valid_o,
    // NAND PHY interface
    output phy_req_t phy_req_o,
    input phy_rsp_t phy_rsp_i,
    // Buffer client port
    output buf_req_t buf_req_o,
    output logic buf_req_valid_o,
    input logic buf_req_ready_i,
    input buf_rsp_t buf_rsp_i,
    input logic buf_rsp_valid_i,
    // Next-slot lookup
    output idn_pkg::idn_slot_t nxt_slot_o,
    output logic nxt_valid_o,
    input logic nxt_ready_i,
    input idn_pkg::idn_slot_t nxt_rsp_i,
    input logic nxt_rsp_valid_i,
    // Program slot frees
    output idn_pkg::idn_free_req_t free_o,
    output logic free_valid_o,
    input logic free_ready_i,
    // Decode jobs
    output idn_pkg::idn_dec_job_t dec_job_o,
    output logic dec_job_valid_o,
    input logic dec_job_ready_i,
    // Control and abort by tag
    input idn_pkg::idn_ctl_t ctl_i,
    input logic abort_valid_i,
    input idn_pkg::idn_tag_t abort_tag_i,
    // DQ bus busy this cycle
    output logic dq_busy_o
);

  idn_chan #(
      .CFG      (CFG),
      .CH       (0),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .phy_req_t(phy_req_t),
      .phy_rsp_t(phy_rsp_t)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (op_i),
      .op_valid_i     (op_valid_i),
      .op_ready_o     (op_ready_o),
      .die_room_o     (die_room_o),
      .op_ev_o        (op_ev_o),
      .op_ev_valid_o  (op_ev_valid_o),
      .phy_req_o      (phy_req_o),
      .phy_rsp_i      (phy_rsp_i),
      .buf_req_o      (buf_req_o),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_rsp_i      (buf_rsp_i),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .nxt_slot_o     (nxt_slot_o),
      .nxt_valid_o    (nxt_valid_o),
      .nxt_ready_i    (nxt_ready_i),
      .nxt_rsp_i      (nxt_rsp_i),
      .nxt_rsp_valid_i(nxt_rsp_valid_i),
      .free_o         (free_o),
      .free_valid_o   (free_valid_o),
      .free_ready_i   (free_ready_i),
      .dec_job_o      (dec_job_o),
      .dec_job_valid_o(dec_job_valid_o),
      .dec_job_ready_i(dec_job_ready_i),
      .ctl_i          (ctl_i),
      .abort_valid_i  (abort_valid_i),
      .abort_tag_i    (abort_tag_i),
      .dq_busy_o      (dq_busy_o)
  );

endmodule

// idn_syn_phy: layout top of the channel's PHY adapter (idn_phy, g_chan[*].u_chan.u_phy).
// Function: idn_phy of channel 0 with the configuration and struct types of idn_syn_pkg, port
//   for port (every channel is the same logic apart from its index).
// Latency, handshakes: those of idn_phy (wiring only).
module idn_syn_phy
  import idn_syn_pkg::*;
#(
    localparam int unsigned B = CFG.PHY_BEATS,
    localparam int unsigned D = CFG.DIES_PER_CH
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // Bus cycle from the sequencer
    input  logic                                                       bus_ce_en_i,
    input  logic                        [idn_pkg::IDN_LDIE_W-1:0]      bus_ce_die_i,
    input  logic                                                       bus_cle_i,
    input  logic                                                       bus_ale_i,
    input  logic                        [                  B-1:0]      bus_we_i,
    input  logic                        [                  B-1:0]      bus_re_i,
    input  logic                        [                  B-1:0][7:0] bus_dq_i,
    input  logic                                                       bus_dqs_oe_i,
    input  logic                                                       bus_rx_seq_i,
    input  logic                                                       bus_rx_first_i,
    input  logic                                                       bus_rx_last_i,
    // Receive side towards the sequencer
    output logic                                                       rxs_valid_o,
    output logic                        [                  B-1:0][7:0] rxs_dq_o,
    output logic                                                       rx_credit_o,
    output logic                                                       rx_busy_o,
    input  logic                                                       cut_i,
    input  idn_chan_pkg::idn_chan_rxd_t                                rxd_i,
    input  logic                                                       rxd_valid_i,
    output logic                                                       rxd_ready_o,
    // Transmit side from the sequencer
    input  idn_chan_pkg::idn_chan_txd_t                                txd_i,
    input  logic                                                       txd_valid_i,
    output logic                                                       txd_ready_o,
    output logic                                                       txq_valid_o,
    input  logic                                                       txq_ready_i,
    output logic                        [                  B-1:0][7:0] txq_dq_o,
    output logic                        [                  B-1:0]      txq_be_o,
    output logic                                                       txq_last_o,
    output logic                                                       txq_jump_o,
    output idn_chan_pkg::idn_chan_col_t                                txq_col_o,
    // Program slot read whole (pulse): its data has left the buffer
    output logic                                                       txr_valid_o,
    output idn_pkg::idn_slot_t                                         txr_slot_o,
    // Synchronized R/B# (1: ready)
    output logic                        [                  D-1:0]      rb_o,
    // NAND PHY interface
    output phy_req_t                                                   phy_req_o,
    input  phy_rsp_t                                                   phy_rsp_i,
    // Buffer client port
    output buf_req_t                                                   buf_req_o,
    output logic                                                       buf_req_valid_o,
    input  logic                                                       buf_req_ready_i,
    input  buf_rsp_t                                                   buf_rsp_i,
    input  logic                                                       buf_rsp_valid_i,
    // Decode jobs
    output idn_pkg::idn_dec_job_t                                      dec_job_o,
    output logic                                                       dec_job_valid_o,
    input  logic                                                       dec_job_ready_i,
    // Abort by tag and operation start (abort list)
    input  logic                                                       abort_valid_i,
    input  idn_pkg::idn_tag_t                                          abort_tag_i,
    input  logic                                                       op_new_valid_i,
    input  idn_pkg::idn_tag_t           [                    1:0]      op_new_tag_i,
    // DQ bus busy this cycle
    output logic                                                       dq_busy_o
);

  idn_phy #(
      .CFG      (CFG),
      .CH       (0),
      .RX_DEPTH (16),         // as idn_chan
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .phy_req_t(phy_req_t),
      .phy_rsp_t(phy_rsp_t)
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bus_ce_en_i    (bus_ce_en_i),
      .bus_ce_die_i   (bus_ce_die_i),
      .bus_cle_i      (bus_cle_i),
      .bus_ale_i      (bus_ale_i),
      .bus_we_i       (bus_we_i),
      .bus_re_i       (bus_re_i),
      .bus_dq_i       (bus_dq_i),
      .bus_dqs_oe_i   (bus_dqs_oe_i),
      .bus_rx_seq_i   (bus_rx_seq_i),
      .bus_rx_first_i (bus_rx_first_i),
      .bus_rx_last_i  (bus_rx_last_i),
      .rxs_valid_o    (rxs_valid_o),
      .rxs_dq_o       (rxs_dq_o),
      .rx_credit_o    (rx_credit_o),
      .rx_busy_o      (rx_busy_o),
      .cut_i          (cut_i),
      .rxd_i          (rxd_i),
      .rxd_valid_i    (rxd_valid_i),
      .rxd_ready_o    (rxd_ready_o),
      .txd_i          (txd_i),
      .txd_valid_i    (txd_valid_i),
      .txd_ready_o    (txd_ready_o),
      .txq_valid_o    (txq_valid_o),
      .txq_ready_i    (txq_ready_i),
      .txq_dq_o       (txq_dq_o),
      .txq_be_o       (txq_be_o),
      .txq_last_o     (txq_last_o),
      .txq_jump_o     (txq_jump_o),
      .txq_col_o      (txq_col_o),
      .txr_valid_o    (txr_valid_o),
      .txr_slot_o     (txr_slot_o),
      .rb_o           (rb_o),
      .phy_req_o      (phy_req_o),
      .phy_rsp_i      (phy_rsp_i),
      .buf_req_o      (buf_req_o),
      .buf_req_valid_o(buf_req_valid_o),
      .buf_req_ready_i(buf_req_ready_i),
      .buf_rsp_i      (buf_rsp_i),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .dec_job_o      (dec_job_o),
      .dec_job_valid_o(dec_job_valid_o),
      .dec_job_ready_i(dec_job_ready_i),
      .abort_valid_i  (abort_valid_i),
      .abort_tag_i    (abort_tag_i),
      .op_new_valid_i (op_new_valid_i),
      .op_new_tag_i   (op_new_tag_i),
      .dq_busy_o      (dq_busy_o)
  );

endmodule

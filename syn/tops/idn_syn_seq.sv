// idn_syn_seq: layout top of the channel's sequencer (idn_seq, g_chan[*].u_chan.u_seq).
// Function: idn_seq of channel 0 with the configuration and struct types of idn_syn_pkg, port
//   for port (every channel is the same logic apart from its index).
// Latency, handshakes: those of idn_seq (wiring only).
module idn_syn_seq
  import idn_syn_pkg::*;
#(
    localparam int unsigned B = CFG.PHY_BEATS,
    localparam int unsigned D = CFG.DIES_PER_CH
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  idn_pkg::idn_ctl_t                                          ctl_i,
    input  logic                                                       abort_valid_i,
    input  idn_pkg::idn_tag_t                                          abort_tag_i,
    // Operations from the die scheduler, events back
    input  idn_pkg::idn_op_t                                           op_i,
    input  logic                                                       op_valid_i,
    output logic                                                       op_ready_o,
    // Per die: the die's pending register is free (an operation for it is taken at once)
    output logic                        [    CFG.DIES_PER_CH-1:0]      die_room_o,
    output idn_pkg::idn_op_ev_t                                        op_ev_o,
    output logic                                                       op_ev_valid_o,
    // Next-slot lookup and program slot frees
    output idn_pkg::idn_slot_t                                         nxt_slot_o,
    output logic                                                       nxt_valid_o,
    input  logic                                                       nxt_ready_i,
    input  idn_pkg::idn_slot_t                                         nxt_rsp_i,
    input  logic                                                       nxt_rsp_valid_i,
    output idn_pkg::idn_free_req_t                                     free_o,
    output logic                                                       free_valid_o,
    input  logic                                                       free_ready_i,
    // Bus cycle towards the PHY adapter
    output logic                                                       bus_ce_en_o,
    output logic                        [idn_pkg::IDN_LDIE_W-1:0]      bus_ce_die_o,
    output logic                                                       bus_cle_o,
    output logic                                                       bus_ale_o,
    output logic                        [                  B-1:0]      bus_we_o,
    output logic                        [                  B-1:0]      bus_re_o,
    output logic                        [                  B-1:0][7:0] bus_dq_o,
    output logic                                                       bus_dqs_oe_o,
    output logic                                                       bus_rx_seq_o,
    output logic                                                       bus_rx_first_o,
    output logic                                                       bus_rx_last_o,
    // PHY adapter receive side
    input  logic                                                       rxs_valid_i,
    input  logic                        [                  B-1:0][7:0] rxs_dq_i,
    input  logic                                                       rx_credit_i,
    input  logic                                                       rx_busy_i,
    output logic                                                       cut_o,
    output idn_chan_pkg::idn_chan_rxd_t                                rxd_o,
    output logic                                                       rxd_valid_o,
    input  logic                                                       rxd_ready_i,
    // PHY adapter transmit side
    output idn_chan_pkg::idn_chan_txd_t                                txd_o,
    output logic                                                       txd_valid_o,
    input  logic                                                       txd_ready_i,
    input  logic                                                       txq_valid_i,
    output logic                                                       txq_ready_o,
    input  logic                        [                  B-1:0][7:0] txq_dq_i,
    input  logic                        [                  B-1:0]      txq_be_i,
    input  logic                                                       txq_last_i,
    input  logic                                                       txq_jump_i,
    input  idn_chan_pkg::idn_chan_col_t                                txq_col_i,
    // Program slot read whole by the PHY adapter (pulse, in descriptor order)
    input  logic                                                       txr_valid_i,
    input  idn_pkg::idn_slot_t                                         txr_slot_i,
    // Synchronized R/B# (1: ready)
    input  logic                        [                  D-1:0]      rb_i,
    // Operation accepted (tags that start on this channel)
    output logic                                                       op_new_valid_o,
    output idn_pkg::idn_tag_t           [                    1:0]      op_new_tag_o
);

  idn_seq #(
      .CFG     (CFG),
      .CH      (0),
      .RX_DEPTH(16)    // as idn_chan
  ) u_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctl_i          (ctl_i),
      .abort_valid_i  (abort_valid_i),
      .abort_tag_i    (abort_tag_i),
      .op_i           (op_i),
      .op_valid_i     (op_valid_i),
      .op_ready_o     (op_ready_o),
      .die_room_o     (die_room_o),
      .op_ev_o        (op_ev_o),
      .op_ev_valid_o  (op_ev_valid_o),
      .nxt_slot_o     (nxt_slot_o),
      .nxt_valid_o    (nxt_valid_o),
      .nxt_ready_i    (nxt_ready_i),
      .nxt_rsp_i      (nxt_rsp_i),
      .nxt_rsp_valid_i(nxt_rsp_valid_i),
      .free_o         (free_o),
      .free_valid_o   (free_valid_o),
      .free_ready_i   (free_ready_i),
      .bus_ce_en_o    (bus_ce_en_o),
      .bus_ce_die_o   (bus_ce_die_o),
      .bus_cle_o      (bus_cle_o),
      .bus_ale_o      (bus_ale_o),
      .bus_we_o       (bus_we_o),
      .bus_re_o       (bus_re_o),
      .bus_dq_o       (bus_dq_o),
      .bus_dqs_oe_o   (bus_dqs_oe_o),
      .bus_rx_seq_o   (bus_rx_seq_o),
      .bus_rx_first_o (bus_rx_first_o),
      .bus_rx_last_o  (bus_rx_last_o),
      .rxs_valid_i    (rxs_valid_i),
      .rxs_dq_i       (rxs_dq_i),
      .rx_credit_i    (rx_credit_i),
      .rx_busy_i      (rx_busy_i),
      .cut_o          (cut_o),
      .rxd_o          (rxd_o),
      .rxd_valid_o    (rxd_valid_o),
      .rxd_ready_i    (rxd_ready_i),
      .txd_o          (txd_o),
      .txd_valid_o    (txd_valid_o),
      .txd_ready_i    (txd_ready_i),
      .txq_valid_i    (txq_valid_i),
      .txq_ready_o    (txq_ready_o),
      .txq_dq_i       (txq_dq_i),
      .txq_be_i       (txq_be_i),
      .txq_last_i     (txq_last_i),
      .txq_jump_i     (txq_jump_i),
      .txq_col_i      (txq_col_i),
      .txr_valid_i    (txr_valid_i),
      .txr_slot_i     (txr_slot_i),
      .rb_i           (rb_i),
      .op_new_valid_o (op_new_valid_o),
      .op_new_tag_o   (op_new_tag_o)
  );

endmodule

// idn_chan: one NAND channel: the channel sequencer and its PHY adapter.
// Function: idn_seq expands operations into bus cycles, interleaves the channel's dies,
//   polls, times out and resets; idn_phy drives the NAND PHY interface, scrambles and
//   descrambles sector areas, counts zero bits, packs beats into buffer words, holds the
//   credited transmit and receive FIFOs and queues decode jobs.
// Latency: see idn_seq and idn_phy; bus cycle to PHY pins 1 cycle.
// Handshakes: op_i, buffer requests, next-slot lookups, frees and decode jobs valid/ready;
//   op_ev_o pulses; buffer and lookup responses without back-pressure.
module idn_chan #(
    parameter idn_pkg::idn_cfg_t CFG       = idn_pkg::IDN_CFG_DATACENTER,
    parameter int unsigned       CH        = 0,
    parameter type               buf_req_t = logic,
    parameter type               buf_rsp_t = logic,
    parameter type               phy_req_t = logic,
    parameter type               phy_rsp_t = logic
) (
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

  import idn_pkg::*;
  import idn_chan_pkg::*;

  localparam int unsigned B = CFG.PHY_BEATS;
  localparam int unsigned D = CFG.DIES_PER_CH;
  localparam int unsigned RX_DEPTH = 16;

  logic                                bus_ce_en;
  logic          [IDN_LDIE_W-1:0]      bus_ce_die;
  logic                                bus_cle;
  logic                                bus_ale;
  logic          [         B-1:0]      bus_we;
  logic          [         B-1:0]      bus_re;
  logic          [         B-1:0][7:0] bus_dq;
  logic                                bus_dqs_oe;
  logic                                bus_rx_seq;
  logic                                bus_rx_first;
  logic                                bus_rx_last;
  logic                                rxs_valid;
  logic          [         B-1:0][7:0] rxs_dq;
  logic                                rx_credit;
  logic                                rx_busy;
  logic                                cut;
  idn_chan_rxd_t                       rxd;
  logic                                rxd_valid;
  logic                                rxd_ready;
  idn_chan_txd_t                       txd;
  logic                                txd_valid;
  logic                                txd_ready;
  logic                                txq_valid;
  logic                                txq_ready;
  logic          [         B-1:0][7:0] txq_dq;
  logic          [         B-1:0]      txq_be;
  logic                                txq_last;
  logic                                txq_jump;
  logic          [  CH_COL_W-1:0]      txq_col;
  logic                                txr_valid;
  idn_slot_t                           txr_slot;
  logic          [         D-1:0]      rb;
  logic                                op_new_valid;
  idn_tag_t      [           1:0]      op_new_tag;

  idn_seq #(
      .CFG     (CFG),
      .CH      (CH),
      .RX_DEPTH(RX_DEPTH)
  ) u_seq (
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
      .bus_ce_en_o    (bus_ce_en),
      .bus_ce_die_o   (bus_ce_die),
      .bus_cle_o      (bus_cle),
      .bus_ale_o      (bus_ale),
      .bus_we_o       (bus_we),
      .bus_re_o       (bus_re),
      .bus_dq_o       (bus_dq),
      .bus_dqs_oe_o   (bus_dqs_oe),
      .bus_rx_seq_o   (bus_rx_seq),
      .bus_rx_first_o (bus_rx_first),
      .bus_rx_last_o  (bus_rx_last),
      .rxs_valid_i    (rxs_valid),
      .rxs_dq_i       (rxs_dq),
      .rx_credit_i    (rx_credit),
      .rx_busy_i      (rx_busy),
      .cut_o          (cut),
      .rxd_o          (rxd),
      .rxd_valid_o    (rxd_valid),
      .rxd_ready_i    (rxd_ready),
      .txd_o          (txd),
      .txd_valid_o    (txd_valid),
      .txd_ready_i    (txd_ready),
      .txq_valid_i    (txq_valid),
      .txq_ready_o    (txq_ready),
      .txq_dq_i       (txq_dq),
      .txq_be_i       (txq_be),
      .txq_last_i     (txq_last),
      .txq_jump_i     (txq_jump),
      .txq_col_i      (txq_col),
      .txr_valid_i    (txr_valid),
      .txr_slot_i     (txr_slot),
      .rb_i           (rb),
      .op_new_valid_o (op_new_valid),
      .op_new_tag_o   (op_new_tag)
  );

  idn_phy #(
      .CFG      (CFG),
      .CH       (CH),
      .RX_DEPTH (RX_DEPTH),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .phy_req_t(phy_req_t),
      .phy_rsp_t(phy_rsp_t)
  ) u_phy (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bus_ce_en_i    (bus_ce_en),
      .bus_ce_die_i   (bus_ce_die),
      .bus_cle_i      (bus_cle),
      .bus_ale_i      (bus_ale),
      .bus_we_i       (bus_we),
      .bus_re_i       (bus_re),
      .bus_dq_i       (bus_dq),
      .bus_dqs_oe_i   (bus_dqs_oe),
      .bus_rx_seq_i   (bus_rx_seq),
      .bus_rx_first_i (bus_rx_first),
      .bus_rx_last_i  (bus_rx_last),
      .rxs_valid_o    (rxs_valid),
      .rxs_dq_o       (rxs_dq),
      .rx_credit_o    (rx_credit),
      .rx_busy_o      (rx_busy),
      .cut_i          (cut),
      .rxd_i          (rxd),
      .rxd_valid_i    (rxd_valid),
      .rxd_ready_o    (rxd_ready),
      .txd_i          (txd),
      .txd_valid_i    (txd_valid),
      .txd_ready_o    (txd_ready),
      .txq_valid_o    (txq_valid),
      .txq_ready_i    (txq_ready),
      .txq_dq_o       (txq_dq),
      .txq_be_o       (txq_be),
      .txq_last_o     (txq_last),
      .txq_jump_o     (txq_jump),
      .txq_col_o      (txq_col),
      .txr_valid_o    (txr_valid),
      .txr_slot_o     (txr_slot),
      .rb_o           (rb),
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
      .op_new_valid_i (op_new_valid),
      .op_new_tag_i   (op_new_tag),
      .dq_busy_o      (dq_busy_o)
  );

endmodule

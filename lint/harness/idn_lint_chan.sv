// idn_lint_chan: lint and elaboration top of one NAND channel (sequencer and PHY adapter).
// Function: instantiates idn_chan with the real configuration types; inputs come from a
//   free-running LFSR, outputs are XOR-reduced into a register so nothing is removed. The
//   harness has no ports: clock and reset are tied off (it is only read by lint and
//   elaboration, never simulated), which keeps every net driven.
// Latency, handshakes: none (harness only).
`include "idn_typedefs.svh"

module idn_lint_chan;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned CH = CFG.NUM_CH - 1;

  logic        clk_i;
  logic        rst_ni;
  logic        fold_q;
  logic [63:0] stim_q;

  assign clk_i  = 1'b0;
  assign rst_ni = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stim_q <= 64'h1;
    end else begin
      stim_q <= {stim_q[62:0], stim_q[63] ^ stim_q[62] ^ stim_q[60] ^ stim_q[59]};
    end
  end

  idn_pkg::idn_op_t                             op;
  logic                                         op_ready;
  logic                   [CFG.DIES_PER_CH-1:0] die_room;
  idn_pkg::idn_op_ev_t                          op_ev;
  logic                                         op_ev_valid;
  phy_req_t                                     phy_req;
  phy_rsp_t                                     phy_rsp;
  buf_req_t                                     buf_req;
  logic                                         buf_req_valid;
  buf_rsp_t                                     buf_rsp;
  idn_pkg::idn_slot_t                           nxt_slot;
  logic                                         nxt_slot_valid;
  idn_pkg::idn_free_req_t                       free;
  logic                                         free_valid;
  idn_pkg::idn_dec_job_t                        dec_job;
  logic                                         dec_job_valid;
  idn_pkg::idn_ctl_t                            ctl;
  logic                                         dq_busy;

  always_comb begin
    op            = idn_pkg::idn_op_t'({4{stim_q}});
    ctl           = idn_pkg::idn_ctl_t'({40{stim_q}});
    phy_rsp       = phy_rsp_t'({2{stim_q}});
    buf_rsp.rdata = buf_word_t'({(CFG.AXI_DW / 64) {stim_q ^ 64'h5A5A}});
  end

  idn_chan #(
      .CFG      (CFG),
      .CH       (CH),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .phy_req_t(phy_req_t),
      .phy_rsp_t(phy_rsp_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op_i           (op),
      .op_valid_i     (stim_q[3]),
      .op_ready_o     (op_ready),
      .die_room_o     (die_room),
      .op_ev_o        (op_ev),
      .op_ev_valid_o  (op_ev_valid),
      .phy_req_o      (phy_req),
      .phy_rsp_i      (phy_rsp),
      .buf_req_o      (buf_req),
      .buf_req_valid_o(buf_req_valid),
      .buf_req_ready_i(stim_q[7]),
      .buf_rsp_i      (buf_rsp),
      .buf_rsp_valid_i(stim_q[11]),
      .nxt_slot_o     (nxt_slot),
      .nxt_valid_o    (nxt_slot_valid),
      .nxt_ready_i    (stim_q[13]),
      .nxt_rsp_i      (idn_pkg::idn_slot_t'(stim_q[29:20])),
      .nxt_rsp_valid_i(stim_q[17]),
      .free_o         (free),
      .free_valid_o   (free_valid),
      .free_ready_i   (stim_q[19]),
      .dec_job_o      (dec_job),
      .dec_job_valid_o(dec_job_valid),
      .dec_job_ready_i(stim_q[23]),
      .ctl_i          (ctl),
      .abort_valid_i  (stim_q[31]),
      .abort_tag_i    (stim_q[47:40]),
      .dq_busy_o      (dq_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= 1'b0;
    end else begin
      fold_q <= ^{op_ready, die_room, op_ev, op_ev_valid, phy_req, buf_req, buf_req_valid, nxt_slot,
                  nxt_slot_valid, free, free_valid, dec_job, dec_job_valid, dq_busy};
    end
  end

endmodule

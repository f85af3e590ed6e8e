// idn_lint_buf: lint and elaboration top of the buffer manager.
// Function: instantiates idn_buf with the real configuration types; inputs come from a
//   free-running LFSR, outputs are XOR-reduced into a register so nothing is removed. The
//   harness has no ports: clock and reset are tied off (it is only read by lint and
//   elaboration, never simulated), which keeps every net driven.
// Latency, handshakes: none (harness only).
`include "idn_typedefs.svh"

module idn_lint_buf;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned N_CLI = CFG.NUM_CH + CFG.NUM_LANES + 3;
  localparam int unsigned N_NXT = CFG.NUM_CH + 1;
  localparam int unsigned N_FREE = CFG.NUM_CH + 2;
  localparam int unsigned SIW = $clog2(CFG.BUF_SECTORS);
  localparam int unsigned SW = idn_pkg::idn_slot_words(CFG);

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

  buf_req_t               [            N_CLI-1:0] req;
  logic                   [            N_CLI-1:0] req_valid;
  logic                   [            N_CLI-1:0] req_ready;
  buf_rsp_t               [            N_CLI-1:0] rsp;
  logic                   [            N_CLI-1:0] rsp_valid;
  idn_pkg::idn_res_req_t                          res_req;
  logic                                           res_req_ready;
  idn_pkg::idn_res_rsp_t                          res_rsp;
  logic                                           res_rsp_valid;
  idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_slot;
  logic                   [            N_NXT-1:0] nxt_slot_ready;
  idn_pkg::idn_slot_t     [            N_NXT-1:0] nxt_rsp;
  logic                   [            N_NXT-1:0] nxt_rsp_valid;
  idn_pkg::idn_free_req_t [           N_FREE-1:0] free;
  logic                   [           N_FREE-1:0] free_ready;
  idn_pkg::idn_ctl_t                              ctl;
  logic                   [idn_pkg::IDN_SLOT_W:0] free_count;

  for (genvar i = 0; i < N_CLI; i++) begin : g_cli
    assign req[i].we   = stim_q[i];
    assign req[i].slot = idn_pkg::idn_slot_t'(stim_q[i+:SIW]);
    logic [31:0] w;
    assign w            = 32'(stim_q[i+8+:5]);
    assign req[i].word  = idn_pkg::IDN_BWORD_W'((w < SW) ? w : w - SW);
    assign req[i].wdata = buf_word_t'({(CFG.AXI_DW / 64) {stim_q ^ 64'(i)}});
  end
  assign req_valid = stim_q[N_CLI+1:2];

  for (genvar i = 0; i < N_NXT; i++) begin : g_nxt
    assign nxt_slot[i] = idn_pkg::idn_slot_t'(stim_q[i+3+:SIW]);
  end
  for (genvar i = 0; i < N_FREE; i++) begin : g_free
    assign free[i].prog = stim_q[i+5];
    assign free[i].slot = idn_pkg::idn_slot_t'(stim_q[i+7+:SIW]);
  end

  idn_pkg::idn_res_rel_t rel;
  logic rel_ready;
  logic [idn_pkg::IDN_SLOT_W:0] prog_room;
  assign rel.head_slot = idn_pkg::idn_slot_t'(stim_q[SIW-1:0]);
  assign rel.count     = {1'b0, stim_q[53:49]};

  assign res_req.prog  = stim_q[40];
  assign res_req.count = {1'b0, stim_q[45:41]};

  always_comb begin
    ctl            = '0;
    ctl.prog_quota = stim_q[59:50];
  end

  idn_buf #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (req),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .rsp_o          (rsp),
      .rsp_valid_o    (rsp_valid),
      .res_req_i      (res_req),
      .res_req_valid_i(stim_q[46]),
      .res_req_ready_o(res_req_ready),
      .res_rsp_o      (res_rsp),
      .res_rsp_valid_o(res_rsp_valid),
      .res_rsp_ready_i(stim_q[47]),
      .nxt_slot_i     (nxt_slot),
      .nxt_valid_i    (stim_q[N_NXT+20:21]),
      .nxt_ready_o    (nxt_slot_ready),
      .nxt_rsp_o      (nxt_rsp),
      .nxt_rsp_valid_o(nxt_rsp_valid),
      .free_i         (free),
      .free_valid_i   (stim_q[N_FREE+30:31]),
      .free_ready_o   (free_ready),
      .rel_i          (rel),
      .rel_valid_i    (stim_q[48]),
      .rel_ready_o    (rel_ready),
      .ctl_i          (ctl),
      .free_count_o   (free_count),
      .prog_room_o    (prog_room)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= 1'b0;
    end else begin
      fold_q <= ^{req_ready, rsp, rsp_valid, res_req_ready, res_rsp, res_rsp_valid,
                  nxt_slot_ready, nxt_rsp, nxt_rsp_valid, free_ready, free_count, rel_ready,
                  prog_room};
    end
  end

endmodule

// idn_lint_xor: lint and elaboration top of the XOR engine.
// Function: instantiates idn_xor with the real configuration types; inputs come from a
//   free-running LFSR, outputs are XOR-reduced into a register so nothing is removed. The
//   harness has no ports: clock and reset are tied off (it is only read by lint and
//   elaboration, never simulated), which keeps every net driven.
// Latency, handshakes: none (harness only).
`include "idn_typedefs.svh"

module idn_lint_xor;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned NCTX = idn_pkg::idn_xor_ctxs(CFG);
  localparam int unsigned N_STR = 2;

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

  idn_pkg::idn_xor_cmd_t                cmd;
  logic                                 cmd_ready;
  idn_pkg::idn_xor_sw_t     [N_STR-1:0] sw;
  buf_word_t                [N_STR-1:0] sw_data;
  logic                     [N_STR-1:0] sw_ready;
  idn_pkg::idn_xor_poison_t             poison;
  idn_pkg::idn_xor_ro_t                 ro;
  buf_word_t                            ro_data;
  logic                                 ro_valid;
  idn_pkg::idn_xor_st_t     [ NCTX-1:0] st;

  assign cmd.op    = idn_pkg::idn_xor_op_e'(stim_q[1:0]);
  assign cmd.ctx   = stim_q[3:2];
  assign cmd.clear = stim_q[4];
  for (genvar i = 0; i < N_STR; i++) begin : g_sw
    assign sw[i]      = idn_pkg::idn_xor_sw_t'(stim_q[i+10+:$bits(idn_pkg::idn_xor_sw_t)]);
    assign sw_data[i] = buf_word_t'({(CFG.AXI_DW / 64) {stim_q ^ 64'(i)}});
  end
  assign poison.ctx    = stim_q[6:5];
  assign poison.cancel = stim_q[7];

  idn_xor #(
      .CFG   (CFG),
      .word_t(buf_word_t)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_i         (cmd),
      .cmd_valid_i   (stim_q[8]),
      .cmd_ready_o   (cmd_ready),
      .sw_i          (sw),
      .sw_data_i     (sw_data),
      .sw_valid_i    (stim_q[41:40]),
      .sw_ready_o    (sw_ready),
      .poison_i      (poison),
      .poison_valid_i(stim_q[9]),
      .ro_o          (ro),
      .ro_data_o     (ro_data),
      .ro_valid_o    (ro_valid),
      .ro_ready_i    (stim_q[42]),
      .st_o          (st)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= 1'b0;
    end else begin
      fold_q <= ^{cmd_ready, sw_ready, ro, ro_data, ro_valid, st};
    end
  end

endmodule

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
  idn_pkg::idn_xor_poison_t             pout;
  idn_pkg::idn_xor_ro_t                 ro;
  buf_word_t                            ro_data;
  logic                                 ro_valid;
  idn_pkg::idn_xor_st_t     [ NCTX-1:0] st;

  assign cmd.op    = idn_pkg::idn_xor_op_e'(stim_q[1:0]);
  assign cmd.ctx   = stim_q[3:2];
  assign cmd.clear = stim_q[4];
  assign cmd.outc  = stim_q[5];
  for (genvar i = 0; i < N_STR; i++) begin : g_sw
    assign sw[i]      = idn_pkg::idn_xor_sw_t'(stim_q[i+10+:$bits(idn_pkg::idn_xor_sw_t)]);
    assign sw_data[i] = buf_word_t'({(CFG.AXI_DW / 64) {stim_q ^ 64'(i)}});
  end
  assign poison.ctx    = stim_q[6:5];
  assign poison.cancel = stim_q[7];
  assign poison.done   = stim_q[32];
  assign poison.clean  = stim_q[33];
  assign pout          = idn_pkg::idn_xor_poison_t'(stim_q[30+:$bits(idn_pkg::idn_xor_poison_t)]);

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
      .pout_i        (pout),
      .pout_valid_i  (stim_q[61]),
      .ro_o          (ro),
      .ro_data_o     (ro_data),
      .ro_valid_o    (ro_valid),
      .ro_ready_i    (stim_q[42]),
      .st_o          (st)
  );

  // Read-out unit of the integration
  logic [1023:0] stim_w;
  assign stim_w = {16{stim_q}};

  idn_pkg::idn_tag_t                               r_sgl_tag;
  logic                                            r_sgl_valid;
  logic                                            r_req_ready;
  logic                  [idn_pkg::IDN_XCTX_W-1:0] r_xrd_ctx;
  logic                                            r_xrd_valid;
  logic                                            r_ro_ready;
  mem_req_t                                        r_wr_req;
  logic                                            r_wr_req_valid;
  mem_wdat_t                                       r_wr_dat;
  logic                                            r_wr_dat_valid;
  logic                                            r_wr_rsp_ready;
  idn_pkg::idn_cpl_req_t                           r_cpl;
  logic                                            r_cpl_valid;

  idn_xor_rdo #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) u_rdo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (idn_pkg::idn_xro_req_t'(stim_w[100+:$bits(idn_pkg::idn_xro_req_t)])),
      .req_valid_i   (stim_q[43]),
      .req_ready_o   (r_req_ready),
      .abort_valid_i (stim_q[63]),
      .abort_tag_i   (idn_pkg::idn_tag_t'(stim_w[400+:$bits(idn_pkg::idn_tag_t)])),
      .sgl_tag_o     (r_sgl_tag),
      .sgl_valid_o   (r_sgl_valid),
      .sgl_ready_i   (stim_q[44]),
      .sgl_i         (idn_pkg::idn_sgl_t'(stim_w[200+:$bits(idn_pkg::idn_sgl_t)])),
      .sgl_valid_i   (stim_q[45]),
      .xrd_ctx_o     (r_xrd_ctx),
      .xrd_valid_o   (r_xrd_valid),
      .xrd_ready_i   (stim_q[46]),
      .ro_i          (ro),
      .ro_data_i     (ro_data),
      .ro_valid_i    (ro_valid),
      .ro_ready_o    (r_ro_ready),
      .wr_req_o      (r_wr_req),
      .wr_req_valid_o(r_wr_req_valid),
      .wr_req_ready_i(stim_q[47]),
      .wr_dat_o      (r_wr_dat),
      .wr_dat_valid_o(r_wr_dat_valid),
      .wr_dat_ready_i(stim_q[48]),
      .wr_rsp_i      (mem_wrsp_t'(stim_w[300+:$bits(mem_wrsp_t)])),
      .wr_rsp_valid_i(stim_q[49]),
      .wr_rsp_ready_o(r_wr_rsp_ready),
      .cpl_o         (r_cpl),
      .cpl_valid_o   (r_cpl_valid),
      .cpl_ready_i   (stim_q[60])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= 1'b0;
    end else begin
      fold_q <= ^{cmd_ready, sw_ready, ro, ro_data, ro_valid, st, r_sgl_tag, r_sgl_valid,
                  r_req_ready, r_xrd_ctx, r_xrd_valid, r_ro_ready, r_wr_req, r_wr_req_valid,
                  r_wr_dat, r_wr_dat_valid, r_wr_rsp_ready, r_cpl, r_cpl_valid};
    end
  end

endmodule

// idn_lint_axi: lint and elaboration top of the AXI bridge and the AXI master.
// Function: the master drives the core side of the bridge; every other input comes from a
//   free-running LFSR, and every output is folded into a register. No ports: the clocks
//   and the reset are tied off (the design is only read by lint and elaboration).
// Latency, handshakes: none (not a functional design).
`include "idn_typedefs.svh"
module idn_lint_axi;
  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned N_RD = 2;
  localparam int unsigned N_WR = 2;
  localparam int unsigned STIM_W = 4096;

  logic clk_i;
  logic clk_host_i;
  logic rst_ni;
  logic fold_q;

  assign clk_i      = 1'b0;
  assign clk_host_i = 1'b0;
  assign rst_ni     = 1'b1;

  logic [      63:0] lfsr_q;
  logic [STIM_W-1:0] stim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= 64'h1;
      stim_q <= '0;
    end else begin
      lfsr_q <= {lfsr_q[62:0], lfsr_q[63] ^ lfsr_q[62] ^ lfsr_q[60] ^ lfsr_q[59]};
      stim_q <= {stim_q[STIM_W-65:0], lfsr_q};
    end
  end

  mem_req_t  [N_RD-1:0] rd_req;
  logic      [N_RD-1:0] rd_req_ready;
  mem_rdat_t [N_RD-1:0] rd_dat;
  logic      [N_RD-1:0] rd_dat_valid;
  mem_req_t  [N_WR-1:0] wr_req;
  logic      [N_WR-1:0] wr_req_ready;
  mem_wdat_t [N_WR-1:0] wr_dat;
  logic      [N_WR-1:0] wr_dat_ready;
  mem_wrsp_t [N_WR-1:0] wr_rsp;
  logic      [N_WR-1:0] wr_rsp_valid;
  axi_req_t             core_req;
  axi_rsp_t             core_rsp;
  axi_req_t             host_req;
  axi_rsp_t             host_rsp;

  assign rd_req   = stim_q[0+:$bits(rd_req)];
  assign wr_req   = stim_q[200+:$bits(wr_req)];
  assign wr_dat   = stim_q[400+:$bits(wr_dat)];
  assign host_rsp = stim_q[1600+:$bits(host_rsp)];

  idn_axi_master #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .N_RD      (N_RD),
      .N_WR      (N_WR)
  ) u_master (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_req_i      (rd_req),
      .rd_req_valid_i(stim_q[3000+:N_RD]),
      .rd_req_ready_o(rd_req_ready),
      .rd_dat_o      (rd_dat),
      .rd_dat_valid_o(rd_dat_valid),
      .rd_dat_ready_i(stim_q[3010+:N_RD]),
      .wr_req_i      (wr_req),
      .wr_req_valid_i(stim_q[3020+:N_WR]),
      .wr_req_ready_o(wr_req_ready),
      .wr_dat_i      (wr_dat),
      .wr_dat_valid_i(stim_q[3030+:N_WR]),
      .wr_dat_ready_o(wr_dat_ready),
      .wr_rsp_o      (wr_rsp),
      .wr_rsp_valid_o(wr_rsp_valid),
      .wr_rsp_ready_i(stim_q[3040+:N_WR]),
      .axi_req_o     (core_req),
      .axi_rsp_i     (core_rsp)
  );

  idn_axi_bridge #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_bridge (
      .clk_host_i (clk_host_i),
      .rst_host_ni(rst_ni),
      .m_axi_req_o(host_req),
      .m_axi_rsp_i(host_rsp),
      .clk_core_i (clk_i),
      .rst_core_ni(rst_ni),
      .s_axi_req_i(core_req),
      .s_axi_rsp_o(core_rsp)
  );

  logic fold_host_q;
  always_ff @(posedge clk_host_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_host_q <= 1'b0;
    end else begin
      fold_host_q <= ^host_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= 1'b0;
    end else begin
      fold_q <= ^{rd_req_ready, rd_dat, rd_dat_valid, wr_req_ready, wr_dat_ready, wr_rsp,
                  wr_rsp_valid, fold_host_q};
    end
  end
endmodule

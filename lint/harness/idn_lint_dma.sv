// idn_lint_dma: lint and elaboration top of the DMA.
// Function: instantiates idn_dma with the real configuration types; inputs come from a
//   free-running LFSR, outputs are XOR-reduced into a register so nothing is removed. The
//   harness has no ports: clock and reset are tied off (it is only read by lint and
//   elaboration, never simulated), which keeps every net driven.
// Latency, handshakes: none (harness only).
`include "idn_typedefs.svh"

module idn_lint_dma;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned STIM_W = 1024;

  logic              clk_i;
  logic              rst_ni;
  logic              fold_q;
  logic [STIM_W-1:0] stim_q;

  assign clk_i  = 1'b0;
  assign rst_ni = 1'b1;

  // Wide stimulus: the 64-bit LFSR mixed with a rotation of itself and the word index.
  logic [63:0] lfsr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= 64'h1;
    end else begin
      lfsr_q <= {lfsr_q[62:0], lfsr_q[63] ^ lfsr_q[62] ^ lfsr_q[60] ^ lfsr_q[59]};
    end
  end
  // XOR stream 0 and the parity fill
  idn_pkg::idn_xor_sw_t                           xsw0;
  logic                 [         CFG.AXI_DW-1:0] xsw0_data;
  logic                                           xsw0_valid;
  logic                 [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx;
  logic                                           xrd_valid;
  logic                                           ro_ready;

  for (genvar i = 0; i < STIM_W / 64; i++) begin : g_stim
    always_ff @(posedge clk_i) begin
      stim_q[i*64+:64] <= lfsr_q ^ {lfsr_q[0+:8], lfsr_q[63:8]} ^ 64'(i);
    end
  end

  mem_req_t                                  rd_req;
  logic                                      rd_req_valid;
  logic                                      rd_dat_ready;
  mem_req_t                                  wr_req;
  logic                                      wr_req_valid;
  mem_wdat_t                                 wr_dat;
  logic                                      wr_dat_valid;
  logic                                      wr_rsp_ready;
  buf_req_t                                  bufr_req;
  logic                                      bufr_req_valid;
  buf_req_t                                  bufw_req;
  logic                                      bufw_req_valid;
  idn_pkg::idn_slot_t                        nxt_slot;
  logic                                      nxt_valid;
  idn_pkg::idn_free_req_t                    free;
  logic                                      free_valid;
  logic                                      prog_fetch_ready;
  idn_pkg::idn_enc_job_t                     enc_job;
  logic                                      enc_job_valid;
  logic                                      enc_done_ready;
  idn_pkg::idn_tag_t                         prog_ready_tag;
  logic                                      prog_ready_valid;
  logic                                      prog_ready_err;
  logic                                      deliver_ready;
  idn_pkg::idn_dma_ev_t                      dma_ev;
  logic                                      dma_ev_valid;
  idn_pkg::idn_tag_t                         sgl_tag;
  logic                                      sgl_valid;

  idn_pkg::idn_xor_sw_t                      xsw1;
  logic                     [CFG.AXI_DW-1:0] xsw1_data;
  logic                                      xsw1_valid;
  idn_pkg::idn_xor_poison_t                  xpoison;
  logic                                      xpoison_valid;

  idn_dma #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_req_o(rd_req),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_ready_i(stim_q[0]),
      .rd_dat_i(mem_rdat_t'(stim_q[64+:$bits(mem_rdat_t)])),
      .rd_dat_valid_i(stim_q[1]),
      .rd_dat_ready_o(rd_dat_ready),
      .wr_req_o(wr_req),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_ready_i(stim_q[2]),
      .wr_dat_o(wr_dat),
      .wr_dat_valid_o(wr_dat_valid),
      .wr_dat_ready_i(stim_q[3]),
      .wr_rsp_i(mem_wrsp_t'(stim_q[4+:$bits(mem_wrsp_t)])),
      .wr_rsp_valid_i(stim_q[30]),
      .wr_rsp_ready_o(wr_rsp_ready),
      .bufr_req_o(bufr_req),
      .bufr_req_valid_o(bufr_req_valid),
      .bufr_req_ready_i(stim_q[31]),
      .bufr_rsp_i(buf_rsp_t'(stim_q[STIM_W-1-:$bits(buf_rsp_t)])),
      .bufr_rsp_valid_i(stim_q[32]),
      .bufw_req_o(bufw_req),
      .bufw_req_valid_o(bufw_req_valid),
      .bufw_req_ready_i(stim_q[33]),
      .bufw_rsp_i(buf_rsp_t'(stim_q[STIM_W-3-:$bits(buf_rsp_t)])),
      .bufw_rsp_valid_i(stim_q[34]),
      .nxt_slot_o(nxt_slot),
      .nxt_valid_o(nxt_valid),
      .nxt_ready_i(stim_q[35]),
      .nxt_rsp_i(idn_pkg::idn_slot_t'(stim_q[36+:idn_pkg::IDN_SLOT_W])),
      .nxt_rsp_valid_i(stim_q[46]),
      .free_o(free),
      .free_valid_o(free_valid),
      .free_ready_i(stim_q[47]),
      .prog_fetch_i(idn_pkg::idn_prog_fetch_t'(stim_q[600+:$bits(idn_pkg::idn_prog_fetch_t)])),
      .prog_fetch_valid_i(stim_q[48]),
      .prog_fetch_ready_o(prog_fetch_ready),
      .enc_job_o(enc_job),
      .enc_job_valid_o(enc_job_valid),
      .enc_job_ready_i(stim_q[49]),
      .enc_done_i(idn_pkg::idn_enc_done_t'(stim_q[700+:$bits(idn_pkg::idn_enc_done_t)])),
      .enc_done_valid_i(stim_q[50]),
      .enc_done_ready_o(enc_done_ready),
      .prog_ready_tag_o(prog_ready_tag),
      .prog_ready_valid_o(prog_ready_valid),
      .prog_ready_err_o(prog_ready_err),
      .deliver_i(idn_pkg::idn_deliver_t'(stim_q[750+:$bits(idn_pkg::idn_deliver_t)])),
      .deliver_valid_i(stim_q[51]),
      .deliver_ready_o(deliver_ready),
      .dma_ev_o(dma_ev),
      .dma_ev_valid_o(dma_ev_valid),
      .dma_ev_ready_i(stim_q[52]),
      .sgl_tag_o(sgl_tag),
      .sgl_valid_o(sgl_valid),
      .sgl_ready_i(stim_q[53]),
      .sgl_i(idn_pkg::idn_sgl_t'(stim_q[100+:$bits(idn_pkg::idn_sgl_t)])),
      .sgl_valid_i(stim_q[54]),
      .abort_valid_i(stim_q[55]),
      .abort_tag_i(idn_pkg::idn_tag_t'(stim_q[56+:idn_pkg::IDN_TAG_W])),
      .cmd_valid_i(stim_q[20]),
      .cmd_tag_i(idn_pkg::idn_tag_t'(stim_q[21+:idn_pkg::IDN_TAG_W])),
      .xsw1_o(xsw1),
      .xsw1_data_o(xsw1_data),
      .xsw1_valid_o(xsw1_valid),
      .xsw1_ready_i(stim_q[57]),
      .xpoison_o(xpoison),
      .xpoison_valid_o(xpoison_valid),
      .xsw0_o(xsw0),
      .xsw0_data_o(xsw0_data),
      .xsw0_valid_o(xsw0_valid),
      .xsw0_ready_i(stim_q[58]),
      .xrd_ctx_o(xrd_ctx),
      .xrd_valid_o(xrd_valid),
      .xrd_ready_i(stim_q[59]),
      .ro_i(idn_pkg::idn_xor_ro_t'(stim_q[61+:$bits(idn_pkg::idn_xor_ro_t)])),
      .ro_data_i(stim_q[300+:CFG.AXI_DW]),
      .ro_valid_i(stim_q[60]),
      .ro_ready_o(ro_ready)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_q <= 1'b0;
    end else begin
      fold_q <= ^{rd_req, rd_req_valid, rd_dat_ready, wr_req, wr_req_valid, wr_dat,
                  wr_dat_valid, wr_rsp_ready, bufr_req, bufr_req_valid, bufw_req,
                  bufw_req_valid, nxt_slot, nxt_valid, free, free_valid, prog_fetch_ready,
                  enc_job, enc_job_valid, enc_done_ready, prog_ready_tag, prog_ready_valid,
                  prog_ready_err,
                  deliver_ready, dma_ev, dma_ev_valid, sgl_tag, sgl_valid, xsw1, xsw1_data,
                  xsw1_valid, xpoison, xpoison_valid, xsw0, xsw0_data, xsw0_valid, xrd_ctx,
                  xrd_valid, ro_ready};
    end
  end

endmodule

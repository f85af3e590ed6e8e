// idn_axi_master: AXI4 master of the core domain with read and write memory clients.
// Function: N_RD read clients (0 ring fetch, 1 DMA) and N_WR write clients (0 completion
//   writer, 1 DMA) are arbitrated round robin per channel. Each request is split into INCR
//   bursts of full bus width that never cross 4 KiB and carry at most 256 beats; each burst
//   takes its own ID from a free pool (AXI_MAX_RD read IDs, AXI_MAX_WR write IDs). Read
//   data is routed by ID to its client with the beat index within the request; data of
//   different requests may interleave, beats of one burst stay in order, and the bursts
//   of a split request may answer in any order (last marks the request's final beat
//   delivered). Write data
//   follows the AW order with WLAST at each burst end; one mem_wrsp_t per request after all
//   its B responses (err = OR of SLVERR/DECERR).
// Latency: request to AR/AW valid 2 cycles; R to client 2 cycles; W client to AXI 1 cycle;
//   B to client response 2 cycles. One AR and one AW per cycle, one R and one W beat per
//   cycle sustained.
// Handshakes: clients valid/ready (ready may depend on valid); AXI4 with registered
//   outputs on AR, AW and W, and R/B ready from registered state.
module idn_axi_master #(
    parameter idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter type               axi_req_t  = logic,
    parameter type               axi_rsp_t  = logic,
    parameter type               mem_req_t  = logic,
    parameter type               mem_rdat_t = logic,
    parameter type               mem_wdat_t = logic,
    parameter type               mem_wrsp_t = logic,
    parameter int unsigned       N_RD       = 2,
    parameter int unsigned       N_WR       = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Read clients
    input  mem_req_t  [N_RD-1:0] rd_req_i,
    input  logic      [N_RD-1:0] rd_req_valid_i,
    output logic      [N_RD-1:0] rd_req_ready_o,
    output mem_rdat_t [N_RD-1:0] rd_dat_o,
    output logic      [N_RD-1:0] rd_dat_valid_o,
    input  logic      [N_RD-1:0] rd_dat_ready_i,
    // Write clients
    input  mem_req_t  [N_WR-1:0] wr_req_i,
    input  logic      [N_WR-1:0] wr_req_valid_i,
    output logic      [N_WR-1:0] wr_req_ready_o,
    input  mem_wdat_t [N_WR-1:0] wr_dat_i,
    input  logic      [N_WR-1:0] wr_dat_valid_i,
    output logic      [N_WR-1:0] wr_dat_ready_o,
    output mem_wrsp_t [N_WR-1:0] wr_rsp_o,
    output logic      [N_WR-1:0] wr_rsp_valid_o,
    input  logic      [N_WR-1:0] wr_rsp_ready_i,
    // AXI4 (to the core side of the bridge)
    output axi_req_t             axi_req_o,
    input  axi_rsp_t             axi_rsp_i
);

  localparam int unsigned IDW = CFG.AXI_IDW;
  localparam int unsigned BW = idn_pkg::IDN_MBEATS_W;
  localparam int unsigned RCLI_W = (N_RD > 1) ? $clog2(N_RD) : 1;
  localparam int unsigned WCLI_W = (N_WR > 1) ? $clog2(N_WR) : 1;
  localparam int unsigned NID_RD = CFG.AXI_MAX_RD;
  localparam int unsigned NID_WR = CFG.AXI_MAX_WR;
  localparam int unsigned REC_W = (NID_WR > 1) ? $clog2(NID_WR) : 1;
  localparam int unsigned RREC_W = (NID_RD > 1) ? $clog2(NID_RD) : 1;
  localparam logic [2:0] AX_SIZE = 3'($clog2(CFG.AXI_DW / 8));
  // Normal non-cacheable bufferable memory; unprivileged, secure, data access.
  localparam logic [3:0] AX_CACHE = 4'b0011;
  localparam logic [2:0] AX_PROT = 3'b000;

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_axi_master: illegal configuration");
  end
  if ((N_RD < 1) || (N_WR < 1)) begin : g_check_clients
    $fatal(1, "idn_axi_master: need at least one client each");
  end

  // ---------------------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------------------
  logic                           rd_iss;
  logic [                IDW-1:0] rd_iss_id;
  logic [             RCLI_W-1:0] rd_iss_cli;
  logic [idn_pkg::IDN_MCTX_W-1:0] rd_iss_ctx;
  logic [                 BW-1:0] rd_iss_off;
  logic                           rd_free;
  logic [                IDW-1:0] rd_free_id;
  logic [                IDW-1:0] ar_id;
  logic [         CFG.AXI_AW-1:0] ar_addr;
  logic [                    7:0] ar_len;
  logic                           ar_valid;
  logic                           r_ready;
  logic                           rd_acc;
  logic [             RREC_W-1:0] rd_rec;
  logic                           rd_rec_ok;
  logic [                 BW-1:0] rd_iss_rem;
  logic                           rd_iss_first;
  logic [             RREC_W-1:0] rd_iss_rec;
  logic [                 BW-1:0] unused_rd_iss_beats;
  logic                           unused_rd_iss_last;

  idn_axi_split #(
      .CFG   (CFG),
      .req_t (mem_req_t),
      .N     (N_RD),
      .NID   (NID_RD),
      .USER_W(RREC_W)
  ) u_rd_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (rd_req_i),
      .req_valid_i (rd_req_valid_i),
      .req_ready_o (rd_req_ready_o),
      .user_i      (rd_rec),
      .user_ok_i   (rd_rec_ok),
      .acc_o       (rd_acc),
      .iss_en_i    (1'b1),
      .iss_o       (rd_iss),
      .iss_id_o    (rd_iss_id),
      .iss_cli_o   (rd_iss_cli),
      .iss_ctx_o   (rd_iss_ctx),
      .iss_off_o   (rd_iss_off),
      .iss_beats_o (unused_rd_iss_beats),
      .iss_rem_o   (rd_iss_rem),
      .iss_first_o (rd_iss_first),
      .iss_last_o  (unused_rd_iss_last),
      .iss_user_o  (rd_iss_rec),
      .free_valid_i(rd_free),
      .free_id_i   (rd_free_id),
      .ax_id_o     (ar_id),
      .ax_addr_o   (ar_addr),
      .ax_len_o    (ar_len),
      .ax_valid_o  (ar_valid),
      .ax_ready_i  (axi_rsp_i.ar_ready)
  );

  idn_axi_rresp #(
      .CFG       (CFG),
      .mem_rdat_t(mem_rdat_t),
      .N         (N_RD),
      .NID       (NID_RD)
  ) u_rresp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .iss_i      (rd_iss),
      .iss_id_i   (rd_iss_id),
      .iss_cli_i  (rd_iss_cli),
      .iss_ctx_i  (rd_iss_ctx),
      .iss_off_i  (rd_iss_off),
      .rec_o      (rd_rec),
      .rec_ok_o   (rd_rec_ok),
      .acc_i      (rd_acc),
      .iss_first_i(rd_iss_first),
      .iss_rem_i  (rd_iss_rem),
      .iss_rec_i  (rd_iss_rec),
      .r_id_i     (axi_rsp_i.r.id),
      .r_data_i   (axi_rsp_i.r.data),
      .r_resp_i   (axi_rsp_i.r.resp),
      .r_last_i   (axi_rsp_i.r.last),
      .r_valid_i  (axi_rsp_i.r_valid),
      .r_ready_o  (r_ready),
      .free_o     (rd_free),
      .free_id_o  (rd_free_id),
      .dat_o      (rd_dat_o),
      .dat_valid_o(rd_dat_valid_o),
      .dat_ready_i(rd_dat_ready_i)
  );

  // ---------------------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------------------
  logic                           wr_acc;
  logic [              REC_W-1:0] wr_rec;
  logic                           wr_rec_ok;
  logic                           wr_iss_en;
  logic                           wr_iss;
  logic [                IDW-1:0] wr_iss_id;
  logic [             WCLI_W-1:0] wr_iss_cli;
  logic [idn_pkg::IDN_MCTX_W-1:0] wr_iss_ctx;
  logic [                 BW-1:0] wr_iss_beats;
  logic                           wr_iss_first;
  logic                           wr_iss_last;
  logic [              REC_W-1:0] wr_iss_rec;
  logic                           wr_free;
  logic [                IDW-1:0] wr_free_id;
  logic [                IDW-1:0] aw_id;
  logic [         CFG.AXI_AW-1:0] aw_addr;
  logic [                    7:0] aw_len;
  logic                           aw_valid;
  logic [         CFG.AXI_DW-1:0] w_data;
  logic [       CFG.AXI_DW/8-1:0] w_strb;
  logic                           w_last;
  logic                           w_valid;
  logic                           b_ready;
  logic [                 BW-1:0] unused_wr_iss_off;
  logic [                 BW-1:0] unused_wr_iss_rem;

  idn_axi_split #(
      .CFG   (CFG),
      .req_t (mem_req_t),
      .N     (N_WR),
      .NID   (NID_WR),
      .USER_W(REC_W)
  ) u_wr_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (wr_req_i),
      .req_valid_i (wr_req_valid_i),
      .req_ready_o (wr_req_ready_o),
      .user_i      (wr_rec),
      .user_ok_i   (wr_rec_ok),
      .acc_o       (wr_acc),
      .iss_en_i    (wr_iss_en),
      .iss_o       (wr_iss),
      .iss_id_o    (wr_iss_id),
      .iss_cli_o   (wr_iss_cli),
      .iss_ctx_o   (wr_iss_ctx),
      .iss_off_o   (unused_wr_iss_off),
      .iss_beats_o (wr_iss_beats),
      .iss_rem_o   (unused_wr_iss_rem),
      .iss_first_o (wr_iss_first),
      .iss_last_o  (wr_iss_last),
      .iss_user_o  (wr_iss_rec),
      .free_valid_i(wr_free),
      .free_id_i   (wr_free_id),
      .ax_id_o     (aw_id),
      .ax_addr_o   (aw_addr),
      .ax_len_o    (aw_len),
      .ax_valid_o  (aw_valid),
      .ax_ready_i  (axi_rsp_i.aw_ready)
  );

  idn_axi_wpath #(
      .CFG       (CFG),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .N         (N_WR),
      .NID       (NID_WR)
  ) u_wpath (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_o      (wr_rec),
      .rec_ok_o   (wr_rec_ok),
      .acc_i      (wr_acc),
      .iss_en_o   (wr_iss_en),
      .iss_i      (wr_iss),
      .iss_id_i   (wr_iss_id),
      .iss_cli_i  (wr_iss_cli),
      .iss_ctx_i  (wr_iss_ctx),
      .iss_beats_i(wr_iss_beats),
      .iss_first_i(wr_iss_first),
      .iss_last_i (wr_iss_last),
      .iss_rec_i  (wr_iss_rec),
      .dat_i      (wr_dat_i),
      .dat_valid_i(wr_dat_valid_i),
      .dat_ready_o(wr_dat_ready_o),
      .rsp_o      (wr_rsp_o),
      .rsp_valid_o(wr_rsp_valid_o),
      .rsp_ready_i(wr_rsp_ready_i),
      .w_data_o   (w_data),
      .w_strb_o   (w_strb),
      .w_last_o   (w_last),
      .w_valid_o  (w_valid),
      .w_ready_i  (axi_rsp_i.w_ready),
      .b_id_i     (axi_rsp_i.b.id),
      .b_resp_i   (axi_rsp_i.b.resp),
      .b_valid_i  (axi_rsp_i.b_valid),
      .b_ready_o  (b_ready),
      .free_o     (wr_free),
      .free_id_o  (wr_free_id)
  );

  // ---------------------------------------------------------------------------------------
  // AXI request assembly
  // ---------------------------------------------------------------------------------------
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = ar_id;
    axi_req_o.ar.addr  = ar_addr;
    axi_req_o.ar.len   = ar_len;
    axi_req_o.ar.size  = AX_SIZE;
    axi_req_o.ar.burst = idn_pkg::IDN_AXI_INCR;
    axi_req_o.ar.cache = AX_CACHE;
    axi_req_o.ar.prot  = AX_PROT;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw.id    = aw_id;
    axi_req_o.aw.addr  = aw_addr;
    axi_req_o.aw.len   = aw_len;
    axi_req_o.aw.size  = AX_SIZE;
    axi_req_o.aw.burst = idn_pkg::IDN_AXI_INCR;
    axi_req_o.aw.cache = AX_CACHE;
    axi_req_o.aw.prot  = AX_PROT;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data   = w_data;
    axi_req_o.w.strb   = w_strb;
    axi_req_o.w.last   = w_last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

`ifndef SYNTHESIS
  // Outstanding limits per direction (each burst holds its own ID until its last response).
  int unsigned rd_out_q;
  int unsigned wr_out_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= 0;
      wr_out_q <= 0;
    end else begin
      rd_out_q <= rd_out_q + ((ar_valid && axi_rsp_i.ar_ready) ? 1 : 0) -
          ((axi_rsp_i.r_valid && r_ready && axi_rsp_i.r.last) ? 1 : 0);
      wr_out_q <= wr_out_q + ((aw_valid && axi_rsp_i.aw_ready) ? 1 : 0) -
          ((axi_rsp_i.b_valid && b_ready) ? 1 : 0);
    end
  end
  a_rd_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_out_q <= NID_RD);
  a_wr_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_out_q <= NID_WR);
  a_ar_fixed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid |-> (axi_req_o.ar.burst == idn_pkg::IDN_AXI_INCR) && (axi_req_o.ar.size == AX_SIZE));
`endif

endmodule

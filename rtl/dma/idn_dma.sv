// idn_dma: DMA between host memory and the buffer.
// Function: idn_dma_prog fetches program data into the reserved slot chains and queues the
//   encode jobs (and frees the chain of a failed or aborted fetch); idn_dma_dlv writes
//   delivered read sectors to host memory and frees their slots. This top shares the
//   scatter-list lookup port between them (round-robin with the grant held until accepted;
//   responses return in request order and are routed by a two-entry FIFO of requester
//   indices) and merges their events and their slot frees (round-robin, grant held).
//   idn_dma_stop keeps the per-tag stop state (abort or first write error until the tag's
//   release or the acceptance of its next command), read by both paths when they accept a
//   fetch or a delivery. The delivery path's XOR stream (stream 1 of the XOR engine) leaves
//   on xsw1, the program path's (stream 0) on xsw0; their poisons merge onto xpoison (the
//   delivery path's at once, the program path's in a cycle without one). The program path's
//   parity fill sends context reads on xrd and takes the read-out beats on ro.
// Latency: see the two paths; one cycle of arbitration on the shared ports, none added on
//   the AXI, buffer, free and codec ports.
// Handshakes: valid/ready on every port; sgl_i/sgl_valid_i, bufr_rsp_i and nxt_rsp_i have
//   no ready (each request has room for its response).
module idn_dma #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type mem_req_t = logic,
    parameter type mem_rdat_t = logic,
    parameter type mem_wdat_t = logic,
    parameter type mem_wrsp_t = logic,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // AXI master read client
    output mem_req_t                                  rd_req_o,
    output logic                                      rd_req_valid_o,
    input  logic                                      rd_req_ready_i,
    input  mem_rdat_t                                 rd_dat_i,
    input  logic                                      rd_dat_valid_i,
    output logic                                      rd_dat_ready_o,
    // AXI master write client
    output mem_req_t                                  wr_req_o,
    output logic                                      wr_req_valid_o,
    input  logic                                      wr_req_ready_i,
    output mem_wdat_t                                 wr_dat_o,
    output logic                                      wr_dat_valid_o,
    input  logic                                      wr_dat_ready_i,
    input  mem_wrsp_t                                 wr_rsp_i,
    input  logic                                      wr_rsp_valid_i,
    output logic                                      wr_rsp_ready_o,
    // Buffer read port
    output buf_req_t                                  bufr_req_o,
    output logic                                      bufr_req_valid_o,
    input  logic                                      bufr_req_ready_i,
    input  buf_rsp_t                                  bufr_rsp_i,
    input  logic                                      bufr_rsp_valid_i,
    // Buffer write port
    output buf_req_t                                  bufw_req_o,
    output logic                                      bufw_req_valid_o,
    input  logic                                      bufw_req_ready_i,
    input  buf_rsp_t                                  bufw_rsp_i,
    input  logic                                      bufw_rsp_valid_i,
    // Next-slot lookup
    output idn_pkg::idn_slot_t                        nxt_slot_o,
    output logic                                      nxt_valid_o,
    input  logic                                      nxt_ready_i,
    input  idn_pkg::idn_slot_t                        nxt_rsp_i,
    input  logic                                      nxt_rsp_valid_i,
    // Slot frees (read slots after the host write response; program slots after a failed or
    // aborted fetch)
    output idn_pkg::idn_free_req_t                    free_o,
    output logic                                      free_valid_o,
    input  logic                                      free_ready_i,
    // Program fetches from the scheduler
    input  idn_pkg::idn_prog_fetch_t                  prog_fetch_i,
    input  logic                                      prog_fetch_valid_i,
    output logic                                      prog_fetch_ready_o,
    // Codec
    output idn_pkg::idn_enc_job_t                     enc_job_o,
    output logic                                      enc_job_valid_o,
    input  logic                                      enc_job_ready_i,
    input  idn_pkg::idn_enc_done_t                    enc_done_i,
    input  logic                                      enc_done_valid_i,
    output logic                                      enc_done_ready_o,
    // Program ready pulse to the scheduler
    output idn_pkg::idn_tag_t                         prog_ready_tag_o,
    output logic                                      prog_ready_valid_o,
    output logic                                      prog_ready_err_o,
    // Deliveries from the recovery engine, events back
    input  idn_pkg::idn_deliver_t                     deliver_i,
    input  logic                                      deliver_valid_i,
    output logic                                      deliver_ready_o,
    output idn_pkg::idn_dma_ev_t                      dma_ev_o,
    output logic                                      dma_ev_valid_o,
    input  logic                                      dma_ev_ready_i,
    // Scatter-list lookup in the front end's tag table
    output idn_pkg::idn_tag_t                         sgl_tag_o,
    output logic                                      sgl_valid_o,
    input  logic                                      sgl_ready_i,
    input  idn_pkg::idn_sgl_t                         sgl_i,
    input  logic                                      sgl_valid_i,
    // Abort by tag
    input  logic                                      abort_valid_i,
    input  idn_pkg::idn_tag_t                         abort_tag_i,
    // Front end: command accepted (snoop; ends the stop state of its tag)
    input  logic                                      cmd_valid_i,
    input  idn_pkg::idn_tag_t                         cmd_tag_i,
    // XOR engine: stream 1 (delivered read sectors) and poison of the delivery path
    output idn_pkg::idn_xor_sw_t                      xsw1_o,
    output logic                     [CFG.AXI_DW-1:0] xsw1_data_o,
    output logic                                      xsw1_valid_o,
    input  logic                                      xsw1_ready_i,
    output idn_pkg::idn_xor_poison_t                  xpoison_o,
    output logic                                      xpoison_valid_o,

    // XOR engine: stream 0 (fetched program data), context reads and read-out beats of
    // the parity fill
    output idn_pkg::idn_xor_sw_t                           xsw0_o,
    output logic                 [         CFG.AXI_DW-1:0] xsw0_data_o,
    output logic                                           xsw0_valid_o,
    input  logic                                           xsw0_ready_i,
    output logic                 [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_o,
    output logic                                           xrd_valid_o,
    input  logic                                           xrd_ready_i,
    input  idn_pkg::idn_xor_ro_t                           ro_i,
    input  logic                 [         CFG.AXI_DW-1:0] ro_data_i,
    input  logic                                           ro_valid_i,
    output logic                                           ro_ready_o
);

  import idn_pkg::*;

  // Status outputs of FIFOs sized so that they never fill or whose count is not needed.
  logic unused_in_ready_o_1;
  logic [1:0] unused_count_o_2;

  localparam int unsigned REQ_PROG = 0;
  localparam int unsigned REQ_DLV = 1;
  localparam int unsigned NREQ = 2;

  // Entry counts (DMA chapter, Throughput): one program-sector entry per AXI read ID and one
  // delivery entry per write ID, so that whole-page host buffers (one or two bursts per
  // sector) keep the master's ID pools busy over a long host latency; at most half the
  // buffer's slots per direction, since an entry holds one slot while its sector is in
  // flight (datacenter: 32 and 16; boot, 16 slots: 8 and 8).
  localparam int unsigned HALF_BUF = CFG.BUF_SECTORS / 2;
  localparam int unsigned NPROG = 4;
  localparam int unsigned NSEC = (CFG.AXI_MAX_RD < HALF_BUF) ? CFG.AXI_MAX_RD : HALF_BUF;
  localparam int unsigned NDLV = (CFG.AXI_MAX_WR < HALF_BUF) ? CFG.AXI_MAX_WR : HALF_BUF;

  if (!idn_cfg_ok(CFG)) begin : g_cfg_check
    $fatal(1, "idn_dma: illegal configuration");
  end

  // The write port's read responses carry nothing.
  buf_rsp_t unused_bufw_rsp;
  logic     unused_bufw_rsp_valid;
  assign unused_bufw_rsp       = bufw_rsp_i;
  assign unused_bufw_rsp_valid = bufw_rsp_valid_i;

  // ---------------------------------------------------------------------------------------
  // Paths
  // ---------------------------------------------------------------------------------------
  idn_tag_t      [NREQ-1:0] sub_sgl_tag;
  logic          [NREQ-1:0] sub_sgl_valid;
  logic          [NREQ-1:0] sub_sgl_ready;
  logic          [NREQ-1:0] sub_sgl_rsp_valid;
  idn_dma_ev_t   [NREQ-1:0] sub_ev;
  logic          [NREQ-1:0] sub_ev_valid;
  logic          [NREQ-1:0] sub_ev_ready;
  idn_free_req_t [NREQ-1:0] sub_free;
  logic          [NREQ-1:0] sub_free_valid;
  logic          [NREQ-1:0] sub_free_ready;

  // Stop state per tag: from an abort or a delivery's first write error until the release.
  logic                     fetch_stop;
  logic                     dlv_stop;
  logic                     wr_err_valid;
  idn_tag_t                 wr_err_tag;
  logic                     rel_valid;
  idn_tag_t                 rel_tag;
  idn_tag_t                 rel_head_tag;
  logic                     rel_hold;

  idn_dma_stop #(
      .CFG(CFG)
  ) u_stop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_valid_i(abort_valid_i),
      .abort_tag_i  (abort_tag_i),
      .err_valid_i  (wr_err_valid),
      .err_tag_i    (wr_err_tag),
      .rel_valid_i  (rel_valid),
      .rel_tag_i    (rel_tag),
      .cmd_valid_i  (cmd_valid_i),
      .cmd_tag_i    (cmd_tag_i),
      .fetch_tag_i  (prog_fetch_i.tag),
      .fetch_stop_o (fetch_stop),
      .fetch_take_i (prog_fetch_valid_i && prog_fetch_ready_o),
      .dlv_tag_i    (deliver_i.tag),
      .dlv_stop_o   (dlv_stop),
      .dlv_take_i   (deliver_valid_i && deliver_ready_o && !deliver_i.stop_end)
  );

  // Poisons of the two paths: the delivery path's go at once (valid only), the program
  // path's waits for a cycle without one.
  idn_xor_poison_t dlv_xpoison;
  logic            dlv_xpoison_valid;
  idn_xor_poison_t prog_xpoison;
  logic            prog_xpoison_valid;

  assign xpoison_o       = dlv_xpoison_valid ? dlv_xpoison : prog_xpoison;
  assign xpoison_valid_o = dlv_xpoison_valid || prog_xpoison_valid;

  idn_dma_prog #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .buf_req_t (buf_req_t),
      .NPROG     (NPROG),
      .NSEC      (NSEC)
  ) u_prog (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_i           (prog_fetch_i),
      .fetch_valid_i     (prog_fetch_valid_i),
      .fetch_ready_o     (prog_fetch_ready_o),
      .fetch_stop_i      (fetch_stop),
      .rel_tag_i         (rel_head_tag),
      .rel_hold_o        (rel_hold),
      .sgl_tag_o         (sub_sgl_tag[REQ_PROG]),
      .sgl_valid_o       (sub_sgl_valid[REQ_PROG]),
      .sgl_ready_i       (sub_sgl_ready[REQ_PROG]),
      .sgl_i             (sgl_i),
      .sgl_valid_i       (sub_sgl_rsp_valid[REQ_PROG]),
      .nxt_slot_o        (nxt_slot_o),
      .nxt_valid_o       (nxt_valid_o),
      .nxt_ready_i       (nxt_ready_i),
      .nxt_rsp_i         (nxt_rsp_i),
      .nxt_rsp_valid_i   (nxt_rsp_valid_i),
      .rd_req_o          (rd_req_o),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_dat_i          (rd_dat_i),
      .rd_dat_valid_i    (rd_dat_valid_i),
      .rd_dat_ready_o    (rd_dat_ready_o),
      .bufw_req_o        (bufw_req_o),
      .bufw_req_valid_o  (bufw_req_valid_o),
      .bufw_req_ready_i  (bufw_req_ready_i),
      .enc_job_o         (enc_job_o),
      .enc_job_valid_o   (enc_job_valid_o),
      .enc_job_ready_i   (enc_job_ready_i),
      .enc_done_i        (enc_done_i),
      .enc_done_valid_i  (enc_done_valid_i),
      .enc_done_ready_o  (enc_done_ready_o),
      .prog_ready_tag_o  (prog_ready_tag_o),
      .prog_ready_valid_o(prog_ready_valid_o),
      .prog_ready_err_o  (prog_ready_err_o),
      .free_o            (sub_free[REQ_PROG]),
      .free_valid_o      (sub_free_valid[REQ_PROG]),
      .free_ready_i      (sub_free_ready[REQ_PROG]),
      .ev_o              (sub_ev[REQ_PROG]),
      .ev_valid_o        (sub_ev_valid[REQ_PROG]),
      .ev_ready_i        (sub_ev_ready[REQ_PROG]),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .xsw_o             (xsw0_o),
      .xsw_data_o        (xsw0_data_o),
      .xsw_valid_o       (xsw0_valid_o),
      .xsw_ready_i       (xsw0_ready_i),
      .xpoison_o         (prog_xpoison),
      .xpoison_valid_o   (prog_xpoison_valid),
      .xpoison_ready_i   (!dlv_xpoison_valid),
      .xrd_ctx_o         (xrd_ctx_o),
      .xrd_valid_o       (xrd_valid_o),
      .xrd_ready_i       (xrd_ready_i),
      .ro_i              (ro_i),
      .ro_data_i         (ro_data_i),
      .ro_valid_i        (ro_valid_i),
      .ro_ready_o        (ro_ready_o)
  );

  idn_dma_dlv #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t),
      .NDLV      (NDLV)
  ) u_dlv (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dlv_i           (deliver_i),
      .dlv_valid_i     (deliver_valid_i),
      .dlv_ready_o     (deliver_ready_o),
      .dlv_stop_i      (dlv_stop),
      .err_valid_o     (wr_err_valid),
      .err_tag_o       (wr_err_tag),
      .rel_valid_o     (rel_valid),
      .rel_tag_o       (rel_tag),
      .rel_head_tag_o  (rel_head_tag),
      .rel_hold_i      (rel_hold),
      .sgl_tag_o       (sub_sgl_tag[REQ_DLV]),
      .sgl_valid_o     (sub_sgl_valid[REQ_DLV]),
      .sgl_ready_i     (sub_sgl_ready[REQ_DLV]),
      .sgl_i           (sgl_i),
      .sgl_valid_i     (sub_sgl_rsp_valid[REQ_DLV]),
      .wr_req_o        (wr_req_o),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_dat_o        (wr_dat_o),
      .wr_dat_valid_o  (wr_dat_valid_o),
      .wr_dat_ready_i  (wr_dat_ready_i),
      .wr_rsp_i        (wr_rsp_i),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_ready_o  (wr_rsp_ready_o),
      .bufr_req_o      (bufr_req_o),
      .bufr_req_valid_o(bufr_req_valid_o),
      .bufr_req_ready_i(bufr_req_ready_i),
      .bufr_rsp_i      (bufr_rsp_i),
      .bufr_rsp_valid_i(bufr_rsp_valid_i),
      .free_o          (sub_free[REQ_DLV]),
      .free_valid_o    (sub_free_valid[REQ_DLV]),
      .free_ready_i    (sub_free_ready[REQ_DLV]),
      .ev_o            (sub_ev[REQ_DLV]),
      .ev_valid_o      (sub_ev_valid[REQ_DLV]),
      .ev_ready_i      (sub_ev_ready[REQ_DLV]),
      .abort_valid_i   (abort_valid_i),
      .abort_tag_i     (abort_tag_i),
      .xsw_o           (xsw1_o),
      .xsw_data_o      (xsw1_data_o),
      .xsw_valid_o     (xsw1_valid_o),
      .xsw_ready_i     (xsw1_ready_i),
      .xpoison_o       (dlv_xpoison),
      .xpoison_valid_o (dlv_xpoison_valid)
  );

  // ---------------------------------------------------------------------------------------
  // Scatter-list port: grant held until the front end takes the request
  // ---------------------------------------------------------------------------------------
  logic [NREQ-1:0] sgl_gnt;
  logic            sgl_gnt_idx;
  logic            sgl_fire;
  logic            owner_valid;
  logic            owner;

  idn_rr_arb #(
      .N(NREQ)
  ) u_sgl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (sub_sgl_valid),
      .gnt_o    (sgl_gnt),
      .gnt_idx_o(sgl_gnt_idx),
      .ack_i    (sgl_fire),
      .lock_i   (1'b0)
  );

  assign sgl_valid_o   = (sgl_gnt != '0);
  assign sgl_tag_o     = sub_sgl_tag[sgl_gnt_idx];
  assign sgl_fire      = sgl_valid_o && sgl_ready_i;
  assign sub_sgl_ready = sgl_gnt & {NREQ{sgl_ready_i}};

  // Each path has at most one lookup outstanding, so two entries always have room.
  idn_fifo #(
      .T    (logic),
      .DEPTH(NREQ)
  ) u_sgl_owner (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sgl_fire),
      .in_ready_o (unused_in_ready_o_1),
      .in_data_i  (sgl_gnt_idx),
      .out_valid_o(owner_valid),
      .out_ready_i(sgl_valid_i),
      .out_data_o (owner),
      .count_o    (unused_count_o_2)
  );

  assign sub_sgl_rsp_valid[REQ_PROG] = sgl_valid_i && (owner == 1'b0);
  assign sub_sgl_rsp_valid[REQ_DLV]  = sgl_valid_i && (owner == 1'b1);

  // ---------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------
  logic [NREQ-1:0] ev_gnt;
  logic            ev_gnt_idx;

  idn_rr_arb #(
      .N(NREQ)
  ) u_ev_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (sub_ev_valid),
      .gnt_o    (ev_gnt),
      .gnt_idx_o(ev_gnt_idx),
      .ack_i    (dma_ev_valid_o && dma_ev_ready_i),
      .lock_i   (1'b0)
  );

  assign dma_ev_valid_o = (ev_gnt != '0);
  assign dma_ev_o       = sub_ev[ev_gnt_idx];
  assign sub_ev_ready   = ev_gnt & {NREQ{dma_ev_ready_i}};

  // ---------------------------------------------------------------------------------------
  // Slot frees
  // ---------------------------------------------------------------------------------------
  logic [NREQ-1:0] free_gnt;
  logic            free_gnt_idx;

  idn_rr_arb #(
      .N(NREQ)
  ) u_free_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (sub_free_valid),
      .gnt_o    (free_gnt),
      .gnt_idx_o(free_gnt_idx),
      .ack_i    (free_valid_o && free_ready_i),
      .lock_i   (1'b0)
  );

  assign free_valid_o   = (free_gnt != '0);
  assign free_o         = sub_free[free_gnt_idx];
  assign sub_free_ready = free_gnt & {NREQ{free_ready_i}};

`ifndef SYNTHESIS
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ))
  else $error("idn_dma: slot free not held");
  a_sgl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sgl_valid_o && !sgl_ready_i |=> sgl_valid_o && $stable(
      sgl_tag_o
  ))
  else $error("idn_dma: scatter-list request not held");
  a_sgl_rsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sgl_valid_i |-> owner_valid)
  else $error("idn_dma: scatter-list response without a request");
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dma_ev_valid_o && !dma_ev_ready_i |=> dma_ev_valid_o && $stable(
      dma_ev_o
  ))
  else $error("idn_dma: event not held");
`endif

endmodule

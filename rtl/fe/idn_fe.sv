// idn_fe: front end: ring fetch, descriptor dispatch, tag table and completion writer.
// Function: fetches descriptors from four submission rings (idn_fe_fetch: weighted round
//   robin, prefetch bursts), validates and dispatches them (idn_fe_disp: per-die credits,
//   a copyback's two in one cycle under a credit hold, head-of-line per ring, INVALID and
//   TAG_BUSY handling), holds the tag table
//   (idn_fe_tags: busy bits, meta data, scatter lists for the DMA) and writes completions
//   to four completion rings (idn_fe_cpl). Error events of the three sources (SQ fetch,
//   tag busy, CQ write) are merged, one per cycle, fixed priority in that order. Abort by
//   tag needs no action here: an aborted command keeps its tag until its completion (from
//   the recovery engine) has been written, like any other command.
//   XOR: the dispatch registers accumulates with the XOR engine (xcmd, together with the
//   context readers' read requests xrd), holds parity programs and XOR read-outs aside per
//   context until the context's count is zero, and sends XOR read-outs on xro_o.
// Latency: see the submodules; cmd_o, err_ev_o and cpl_ev_o are registered pulses.
// Handshakes: memory clients, cpl_req and the scatter list request valid/ready; cmd_o is
//   credited per die (no ready); sgl_o, err_ev_o and cpl_ev_o are pulses without ready.
module idn_fe #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               mem_req_t  = logic,
    parameter  type               mem_rdat_t = logic,
    parameter  type               mem_wdat_t = logic,
    parameter  type               mem_wrsp_t = logic,
    localparam int unsigned       NSQ        = CFG.NUM_SQ,
    localparam int unsigned       NDIES      = idn_pkg::idn_num_dies(CFG),
    // XOR contexts of the block (0: no XOR engine, every XOR control byte is invalid)
    parameter  int unsigned       XCTX       = idn_pkg::idn_xor_ctxs(CFG),
    // XOR programs (accumulate, parity) and XOR read-outs served (else invalid)
    parameter  bit                XPRG       = 1'b1,
    parameter  bit                XRO        = 1'b1,
    localparam int unsigned       XN         = (XCTX > 0) ? XCTX : 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Fetch read client of the AXI master
    output mem_req_t                                          rd_req_o,
    output logic                                              rd_req_valid_o,
    input  logic                                              rd_req_ready_i,
    input  mem_rdat_t                                         rd_dat_i,
    input  logic                                              rd_dat_valid_i,
    output logic                                              rd_dat_ready_o,
    // Completion write client of the AXI master
    output mem_req_t                                          wr_req_o,
    output logic                                              wr_req_valid_o,
    input  logic                                              wr_req_ready_i,
    output mem_wdat_t                                         wr_dat_o,
    output logic                                              wr_dat_valid_o,
    input  logic                                              wr_dat_ready_i,
    input  mem_wrsp_t                                         wr_rsp_i,
    input  logic                                              wr_rsp_valid_i,
    output logic                                              wr_rsp_ready_o,
    // Register file
    input  idn_pkg::idn_ctl_t                                 ctl_i,
    input  logic                                              fetch_en_i,
    input  idn_pkg::idn_ring_regs_t [                NSQ-1:0] ring_regs_i,
    output idn_pkg::idn_ring_stat_t [                NSQ-1:0] ring_stat_o,
    // Commands to the die scheduler (credited per die)
    output idn_pkg::idn_cmd_t                                 cmd_o,
    output logic                                              cmd_valid_o,
    input  logic                    [              NDIES-1:0] cmd_credit_i,
    // Completion requests from the recovery engine
    input  idn_pkg::idn_cpl_req_t                             cpl_req_i,
    input  logic                                              cpl_req_valid_i,
    output logic                                              cpl_req_ready_o,
    // Scatter list lookup (DMA)
    input  idn_pkg::idn_tag_t                                 sgl_tag_i,
    input  logic                                              sgl_valid_i,
    output logic                                              sgl_ready_o,
    output idn_pkg::idn_sgl_t                                 sgl_o,
    output logic                                              sgl_valid_o,
    // Abort by tag (pulse)
    input  logic                                              abort_valid_i,
    input  idn_pkg::idn_tag_t                                 abort_tag_i,
    // Events to the register file
    output idn_pkg::idn_err_ev_t                              err_ev_o,
    output logic                                              err_ev_valid_o,
    output idn_pkg::idn_cpl_ev_t                              cpl_ev_o,
    output logic                                              cpl_ev_valid_o,
    output logic                                              busy_o,
    // XOR engine command port and context status
    output idn_pkg::idn_xor_cmd_t                             xcmd_o,
    output logic                                              xcmd_valid_o,
    input  logic                                              xcmd_ready_i,
    input  idn_pkg::idn_xor_st_t    [                 XN-1:0] xst_i,
    // Context read requests (XOR read-out unit, parity program fill)
    input  logic                    [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_i,
    input  logic                                              xrd_valid_i,
    output logic                                              xrd_ready_o,
    // XOR read-outs to the read-out unit
    output idn_pkg::idn_xro_req_t                             xro_o,
    output logic                                              xro_valid_o,
    input  logic                                              xro_ready_i
);

  import idn_pkg::*;

  localparam int unsigned RW = IDN_RIDX_W;
  localparam int unsigned BPD = 512 / CFG.AXI_DW;
  localparam int unsigned WORD_W = (BPD > 1) ? $clog2(BPD) : 1;
  localparam int unsigned META_W = 5;

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_fe: illegal configuration");
  end
  if (CFG.NUM_SQ != CFG.NUM_CQ) begin : g_check_rings
    $fatal(1, "idn_fe: one completion ring per submission ring");
  end

  // Fetch <-> dispatch
  logic     [         NSQ-1:0]         dsc_avail;
  logic     [         NSQ-1:0][RW-1:0] dsc_idx;
  logic                                dsc_rd_en;
  logic     [             1:0]         dsc_rd_ring;
  logic     [      WORD_W-1:0]         dsc_rd_word;
  logic     [  CFG.AXI_DW-1:0]         dsc_rd_data;
  logic                                dsc_pop;
  logic     [             1:0]         dsc_pop_ring;
  logic     [         NSQ-1:0][RW-1:0] sq_head;
  logic     [         NSQ-1:0]         sq_stopped;
  logic     [         NSQ-1:0][RW-1:0] cq_tail;
  logic     [         NSQ-1:0]         cq_stopped;

  // Dispatch <-> tag table, completion writer
  logic     [CFG.NUM_TAGS-1:0]         tag_busy;
  logic     [CFG.NUM_TAGS-1:0]         tag_cplw;
  logic                                tag_cplw_set;
  idn_tag_t                            tag_cplw_tag;
  logic                                tag_set;
  logic                                tag_set_cmd;
  idn_tag_t                            tag_set_tag;
  logic     [             1:0]         tag_set_ring;
  logic     [             1:0]         tag_set_cls;
  logic                                tag_set_irq;
  idn_sgl_t                            tag_set_sgl;
  logic     [         NSQ-1:0]         inv_free;
  logic                                inv_push;
  logic     [             1:0]         inv_ring;
  idn_tag_t                            inv_tag;
  logic                                inv_tag_ok;
  logic     [             1:0]         inv_cls;
  logic                                inv_irq;
  logic                                meta_rd_en;
  idn_tag_t                            meta_rd_tag;
  logic     [      META_W-1:0]         meta_rd_data;
  logic                                tag_free;
  idn_tag_t                            tag_free_tag;

  // Error event sources
  logic                                fe_err_valid;
  logic                                fe_err_ready;
  logic     [             1:0]         fe_err_ring;
  logic     [          RW-1:0]         fe_err_ridx;
  logic                                tb_err_valid;
  logic                                tb_err_ready;
  idn_tag_t                            tb_err_tag;
  logic     [             1:0]         tb_err_ring;
  logic     [          RW-1:0]         tb_err_ridx;
  logic                                cw_err_valid;
  logic                                cw_err_ready;
  idn_tag_t                            cw_err_tag;
  logic     [             1:0]         cw_err_ring;
  logic     [          RW-1:0]         cw_err_ridx;

  idn_fe_fetch #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fetch_en_i    (fetch_en_i),
      .ring_regs_i   (ring_regs_i),
      .sq_head_o     (sq_head),
      .sq_stopped_o  (sq_stopped),
      .rd_req_o      (rd_req_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_dat_i      (rd_dat_i),
      .rd_dat_valid_i(rd_dat_valid_i),
      .rd_dat_ready_o(rd_dat_ready_o),
      .dsc_avail_o   (dsc_avail),
      .dsc_idx_o     (dsc_idx),
      .dsc_rd_en_i   (dsc_rd_en),
      .dsc_rd_ring_i (dsc_rd_ring),
      .dsc_rd_word_i (dsc_rd_word),
      .dsc_rd_data_o (dsc_rd_data),
      .dsc_pop_i     (dsc_pop),
      .dsc_pop_ring_i(dsc_pop_ring),
      .err_valid_o   (fe_err_valid),
      .err_ready_i   (fe_err_ready),
      .err_ring_o    (fe_err_ring),
      .err_ridx_o    (fe_err_ridx)
  );

  idn_fe_disp #(
      .CFG (CFG),
      .XCTX(XCTX),
      .XPRG(XPRG),
      .XRO (XRO)
  ) u_disp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_regs_i   (ring_regs_i),
      .page_bits_i   (ctl_i.page_bits),
      .dsc_avail_i   (dsc_avail),
      .dsc_idx_i     (dsc_idx),
      .dsc_rd_en_o   (dsc_rd_en),
      .dsc_rd_ring_o (dsc_rd_ring),
      .dsc_rd_word_o (dsc_rd_word),
      .dsc_rd_data_i (dsc_rd_data),
      .dsc_pop_o     (dsc_pop),
      .dsc_pop_ring_o(dsc_pop_ring),
      .cmd_o         (cmd_o),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_credit_i  (cmd_credit_i),
      .tag_busy_i    (tag_busy),
      .tag_cplw_i    (tag_cplw),
      .tag_set_o     (tag_set),
      .tag_set_cmd_o (tag_set_cmd),
      .tag_set_tag_o (tag_set_tag),
      .tag_set_ring_o(tag_set_ring),
      .tag_set_cls_o (tag_set_cls),
      .tag_set_irq_o (tag_set_irq),
      .tag_set_sgl_o (tag_set_sgl),
      .inv_free_i    (inv_free),
      .inv_push_o    (inv_push),
      .inv_ring_o    (inv_ring),
      .inv_tag_o     (inv_tag),
      .inv_tag_ok_o  (inv_tag_ok),
      .inv_cls_o     (inv_cls),
      .inv_irq_o     (inv_irq),
      .err_valid_o   (tb_err_valid),
      .err_ready_i   (tb_err_ready),
      .err_tag_o     (tb_err_tag),
      .err_ring_o    (tb_err_ring),
      .err_ridx_o    (tb_err_ridx),
      .xcmd_o        (xcmd_o),
      .xcmd_valid_o  (xcmd_valid_o),
      .xcmd_ready_i  (xcmd_ready_i),
      .xst_i         (xst_i),
      .xrd_ctx_i     (xrd_ctx_i),
      .xrd_valid_i   (xrd_valid_i),
      .xrd_ready_o   (xrd_ready_o),
      .xro_o         (xro_o),
      .xro_valid_o   (xro_valid_o),
      .xro_ready_i   (xro_ready_i),
      .abort_valid_i (abort_valid_i),
      .abort_tag_i   (abort_tag_i),
      .cpl_fire_i    (cpl_req_valid_i && cpl_req_ready_o),
      .cpl_tag_i     (cpl_req_i.tag)
  );

  idn_fe_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (tag_set),
      .set_cmd_i     (tag_set_cmd),
      .set_tag_i     (tag_set_tag),
      .set_meta_i    ({tag_set_ring, tag_set_cls, tag_set_irq}),
      .set_sgl_i     (tag_set_sgl),
      .busy_o        (tag_busy),
      .cplw_o        (tag_cplw),
      .cplw_i        (tag_cplw_set),
      .cplw_tag_i    (tag_cplw_tag),
      .any_busy_o    (busy_o),
      .free_i        (tag_free),
      .free_tag_i    (tag_free_tag),
      .meta_rd_en_i  (meta_rd_en),
      .meta_rd_tag_i (meta_rd_tag),
      .meta_rd_data_o(meta_rd_data),
      .sgl_tag_i     (sgl_tag_i),
      .sgl_valid_i   (sgl_valid_i),
      .sgl_ready_o   (sgl_ready_o),
      .sgl_o         (sgl_o),
      .sgl_valid_o   (sgl_valid_o)
  );

  idn_fe_cpl #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_regs_i    (ring_regs_i),
      .cq_tail_o      (cq_tail),
      .cq_stopped_o   (cq_stopped),
      .cpl_req_i      (cpl_req_i),
      .cpl_req_valid_i(cpl_req_valid_i),
      .cpl_req_ready_o(cpl_req_ready_o),
      .inv_free_o     (inv_free),
      .inv_push_i     (inv_push),
      .inv_ring_i     (inv_ring),
      .inv_tag_i      (inv_tag),
      .inv_tag_ok_i   (inv_tag_ok),
      .inv_cls_i      (inv_cls),
      .inv_irq_i      (inv_irq),
      .meta_rd_en_o   (meta_rd_en),
      .meta_rd_tag_o  (meta_rd_tag),
      .meta_rd_data_i (meta_rd_data),
      .free_o         (tag_free),
      .free_tag_o     (tag_free_tag),
      .cplw_o         (tag_cplw_set),
      .cplw_tag_o     (tag_cplw_tag),
      .wr_req_o       (wr_req_o),
      .wr_req_valid_o (wr_req_valid_o),
      .wr_req_ready_i (wr_req_ready_i),
      .wr_dat_o       (wr_dat_o),
      .wr_dat_valid_o (wr_dat_valid_o),
      .wr_dat_ready_i (wr_dat_ready_i),
      .wr_rsp_i       (wr_rsp_i),
      .wr_rsp_valid_i (wr_rsp_valid_i),
      .wr_rsp_ready_o (wr_rsp_ready_o),
      .cpl_ev_o       (cpl_ev_o),
      .cpl_ev_valid_o (cpl_ev_valid_o),
      .err_valid_o    (cw_err_valid),
      .err_ready_i    (cw_err_ready),
      .err_tag_o      (cw_err_tag),
      .err_ring_o     (cw_err_ring),
      .err_ridx_o     (cw_err_ridx)
  );

  // ---------------------------------------------------------------------------------------
  // Error events: one per cycle, SQ fetch first, then tag busy, then CQ write.
  // ---------------------------------------------------------------------------------------
  assign fe_err_ready = fe_err_valid;
  assign tb_err_ready = tb_err_valid && !fe_err_valid;
  assign cw_err_ready = cw_err_valid && !fe_err_valid && !tb_err_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ev_valid_o <= 1'b0;
      err_ev_o       <= '0;
    end else begin
      err_ev_valid_o <= fe_err_valid || tb_err_valid || cw_err_valid;
      err_ev_o       <= '0;
      if (fe_err_valid) begin
        err_ev_o.code <= IDN_ERR_SQ_FETCH;
        err_ev_o.ring <= fe_err_ring;
        err_ev_o.ridx <= fe_err_ridx;
      end else if (tb_err_valid) begin
        err_ev_o.code <= IDN_ERR_TAG_BUSY;
        err_ev_o.tag  <= tb_err_tag;
        err_ev_o.ring <= tb_err_ring;
        err_ev_o.ridx <= tb_err_ridx;
      end else if (cw_err_valid) begin
        err_ev_o.code <= IDN_ERR_CQ_WRITE;
        err_ev_o.tag  <= cw_err_tag;
        err_ev_o.ring <= cw_err_ring;
        err_ev_o.ridx <= cw_err_ridx;
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      ring_stat_o[r].sq_head    = sq_head[r];
      ring_stat_o[r].sq_stopped = sq_stopped[r];
      ring_stat_o[r].cq_tail    = cq_tail[r];
      ring_stat_o[r].cq_stopped = cq_stopped[r];
    end
  end

  // Only the page bits of the control registers are used here; an abort acts only on the
  // XOR aside slots (dispatch).
  logic unused_inputs;
  assign unused_inputs = ^{ctl_i};

`ifndef SYNTHESIS
  a_cmd_die_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_o |-> (32'(cmd_o.die) < NDIES));
  a_cpl_req_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_valid_i |-> (32'(cpl_req_i.tag) < CFG.NUM_TAGS) &&
      tag_busy[cpl_req_i.tag[$clog2(
      CFG.NUM_TAGS
  )-1:0]]);
  a_err_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fe_err_ready, tb_err_ready, cw_err_ready}
  ));
`endif

endmodule

// idn_dma_prog: program data fetch of the DMA (host memory to buffer slots, encode jobs).
// Function: each accepted idn_prog_fetch_t takes a program entry (idn_dma_prog_ent); the
//   issuer (idn_dma_prog_iss) serves them in arrival order and issues the AXI reads, one
//   sector entry (idn_dma_prog_sec) per sector; beats go straight to their slot word. A
//   landed sector queues an encode job (raw: done at once); after the program's last encode
//   done prog_ready pulses and IDN_DEV_PROG_READY is reported. An AXI read error (AXI_ERR,
//   once) or an abort stops the tag's issue; once its reads and encode jobs have returned the
//   chain is freed (idn_dma_prog_free), prog_ready pulses with its error and DRAINED follows.
//   Re-encode (copyback, reenc): no scatter list, no AXI read, each sector's encode job at
//   once; with discard taken in error (chain freed, DRAINED). XOR: an accumulating program's
//   words also go to stream 0 as they are written (idn_dma_prog_xstr); a parity program's
//   slots are filled from its context's read-out (idn_dma_prog_xfill) merged with the AXI
//   read data into the landing path; a poisoned context ends it as a failed fetch, with
//   IDN_DEV_XOR_POISON in the place of IDN_DEV_AXI_ERR.
// Latency: about 6 cycles per sector and 3 per further piece to issue; AXI reads run in
//   parallel up to the master's limit; prog_ready 2 cycles after the last encode done; the
//   chain free about 4 cycles per slot.
// Handshakes: valid/ready on every port; sgl responses and lookups are in order, no ready;
//   prog_ready is a pulse.
module idn_dma_prog #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type mem_req_t = logic,
    parameter type mem_rdat_t = logic,
    parameter type buf_req_t = logic,
    parameter int unsigned NPROG = 4,
    parameter int unsigned NSEC = 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Program fetches from the scheduler
    input  idn_pkg::idn_prog_fetch_t fetch_i,
    input  logic                     fetch_valid_i,
    output logic                     fetch_ready_o,
    // Stop state of fetch_i.tag (an abort came before the fetch), and the program path's
    // hold of a tag being released (a busy entry or a pending event of rel_tag_i)
    input  logic                     fetch_stop_i,
    input  idn_pkg::idn_tag_t        rel_tag_i,
    output logic                     rel_hold_o,
    // Scatter-list lookup
    output idn_pkg::idn_tag_t        sgl_tag_o,
    output logic                     sgl_valid_o,
    input  logic                     sgl_ready_i,
    input  idn_pkg::idn_sgl_t        sgl_i,
    input  logic                     sgl_valid_i,
    // Next-slot lookup
    output idn_pkg::idn_slot_t       nxt_slot_o,
    output logic                     nxt_valid_o,
    input  logic                     nxt_ready_i,
    input  idn_pkg::idn_slot_t       nxt_rsp_i,
    input  logic                     nxt_rsp_valid_i,
    // AXI master read client
    output mem_req_t                 rd_req_o,
    output logic                     rd_req_valid_o,
    input  logic                     rd_req_ready_i,
    input  mem_rdat_t                rd_dat_i,
    input  logic                     rd_dat_valid_i,
    output logic                     rd_dat_ready_o,
    // Buffer write port
    output buf_req_t                 bufw_req_o,
    output logic                     bufw_req_valid_o,
    input  logic                     bufw_req_ready_i,
    // Codec
    output idn_pkg::idn_enc_job_t    enc_job_o,
    output logic                     enc_job_valid_o,
    input  logic                     enc_job_ready_i,
    input  idn_pkg::idn_enc_done_t   enc_done_i,
    input  logic                     enc_done_valid_i,
    output logic                     enc_done_ready_o,
    // Program ready pulse to the scheduler, events to the recovery engine
    output idn_pkg::idn_tag_t        prog_ready_tag_o,
    output logic                     prog_ready_valid_o,
    output logic                     prog_ready_err_o,
    // Program slot frees after a failed or aborted fetch
    output idn_pkg::idn_free_req_t   free_o,
    output logic                     free_valid_o,
    input  logic                     free_ready_i,
    output idn_pkg::idn_dma_ev_t     ev_o,
    output logic                     ev_valid_o,
    input  logic                     ev_ready_i,
    // Abort by tag
    input  logic                     abort_valid_i,
    input  idn_pkg::idn_tag_t        abort_tag_i,

    // XOR engine: stream 0, poison (ready: no delivery poison in the cycle), context read
    // requests and read-out beats of the parity fill
    output idn_pkg::idn_xor_sw_t                               xsw_o,
    output logic                     [         CFG.AXI_DW-1:0] xsw_data_o,
    output logic                                               xsw_valid_o,
    input  logic                                               xsw_ready_i,
    output idn_pkg::idn_xor_poison_t                           xpoison_o,
    output logic                                               xpoison_valid_o,
    input  logic                                               xpoison_ready_i,
    output logic                     [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_o,
    output logic                                               xrd_valid_o,
    input  logic                                               xrd_ready_i,
    input  idn_pkg::idn_xor_ro_t                               ro_i,
    input  logic                     [         CFG.AXI_DW-1:0] ro_data_i,
    input  logic                                               ro_valid_i,
    output logic                                               ro_ready_o
);

  import idn_pkg::*;

  // Status outputs of a FIFO sized so that it never fills, and its count.
  logic                         unused_order_ready;
  logic [$clog2(NPROG + 1)-1:0] unused_order_count;

  localparam int unsigned WB = CFG.AXI_DW / 8;  // bytes per word
  localparam int unsigned S = CFG.SECTOR_BYTES;
  localparam int unsigned PW = $clog2(NPROG);
  localparam int unsigned SW_ = $clog2(NSEC);
  localparam int unsigned WW = IDN_BWORD_W;
  localparam int unsigned CNT_W = IDN_SECT_W + 1;

  typedef logic [WW-1:0] word_t;
  typedef logic [PW-1:0] pidx_t;
  typedef logic [SW_-1:0] sidx_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [WB-1:0] bmask_t;

  // ---------------------------------------------------------------------------------------
  // Program entries (idn_dma_prog_ent): fetch, sector count and error flag of each entry
  // ---------------------------------------------------------------------------------------
  idn_prog_fetch_t [NPROG-1:0] p_fetch_q;
  cnt_t            [NPROG-1:0] p_total_q;
  logic            [NPROG-1:0] p_err_q;
  idn_slot_t       [NPROG-1:0] p_head;
  pidx_t                       p_alloc;
  logic                        fetch_fire;

  if ((WB > IDN_SEG_UNIT) || (S % IDN_SEG_UNIT != 0)) begin : g_unit_check
    $fatal(1, "idn_dma_prog: words wider than 64 bytes or sectors not in 64-byte units");
  end
  if ((NPROG < 2) || (NSEC < 2)) begin : g_entries_check
    $fatal(1, "idn_dma_prog: at least two entries each");
  end

  // Entries in arrival order for the issuer.
  logic  ord_valid;
  logic  ord_pop;
  pidx_t ord_idx;

  idn_fifo #(
      .T    (pidx_t),
      .DEPTH(NPROG)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_fire),
      .in_ready_o (unused_order_ready),
      .in_data_i  (p_alloc),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_pop),
      .out_data_o (ord_idx),
      .count_o    (unused_order_count)
  );

  // XOR: stream 0 and the parity fill
  logic                     iss_sgl_load;
  idn_xor_ctl_t             iss_xctl;
  logic                     x_room;
  logic                     x_take;
  logic                     x_ret;
  word_t                    x_ret_n;
  logic                     xf_idle;
  logic                     xf_active;
  idn_sect_t                xf_sect;
  logic                     xf_done;
  logic                     xf_end;
  logic                     xf_poison;
  logic                     xf_pois_set;
  mem_rdat_t                xf_beat;
  logic                     xf_beat_valid;
  logic                     xf_beat_ready;
  mem_rdat_t                sec_rd_dat;
  logic                     sec_rd_valid;
  logic                     sec_rd_ready;
  logic                     xf_first_q;
  idn_sect_t                land_sect;
  logic         [NPROG-1:0] x_hold;
  logic         [NPROG-1:0] x_end_req;
  idn_xor_ctl_t [NPROG-1:0] p_xctl_q;
  logic         [NPROG-1:0] p_xacc_q;

  // AXI read data and fill beats alternate at the landing input when both wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xf_first_q <= 1'b0;
    end else if (rd_dat_valid_i && xf_beat_valid && sec_rd_ready) begin
      xf_first_q <= !xf_first_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Issuer, sector entries, chain free
  // ---------------------------------------------------------------------------------------
  sidx_t                 s_alloc;
  logic                  s_alloc_none;
  logic                  sect_start;
  logic                  sect_stop;
  pidx_t                 cur;
  idn_slot_t             iss_slot;
  idn_sect_t             iss_sect;
  word_t                 last_word;
  bmask_t                tail_mask;
  sidx_t                 sidx;
  logic                  piece_fire;
  word_t                 piece_beats;
  logic                  last_piece;
  logic                  seg_stop;
  idn_slot_t             iss_nxt_slot;
  logic                  iss_nxt_valid;
  logic                  iss_lookup_busy;
  logic                  walk_hold;
  idn_slot_t             walk_nxt_slot;
  logic                  walk_nxt_valid;
  logic      [NPROG-1:0] sec_done;
  logic                  beat_err;
  pidx_t                 beat_err_prog;
  logic      [NPROG-1:0] p_ret_err;
  logic                  walk_done;
  pidx_t                 walk_prog;
  logic                  ev_drn;

  idn_dma_prog_iss #(
      .CFG      (CFG),
      .mem_req_t(mem_req_t),
      .NPROG    (NPROG),
      .NSEC     (NSEC)
  ) u_iss (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ord_valid_i    (ord_valid),
      .ord_idx_i      (ord_idx),
      .ord_pop_o      (ord_pop),
      .p_fetch_i      (p_fetch_q),
      .p_err_i        (p_err_q),
      .sgl_tag_o      (sgl_tag_o),
      .sgl_valid_o    (sgl_valid_o),
      .sgl_ready_i    (sgl_ready_i),
      .sgl_i          (sgl_i),
      .sgl_valid_i    (sgl_valid_i),
      .nxt_slot_o     (iss_nxt_slot),
      .nxt_valid_o    (iss_nxt_valid),
      .nxt_ready_i    (nxt_ready_i),
      .nxt_rsp_i      (nxt_rsp_i),
      .nxt_rsp_valid_i(nxt_rsp_valid_i),
      .lookup_hold_i  (walk_hold),
      .lookup_busy_o  (iss_lookup_busy),
      .rd_req_o       (rd_req_o),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .s_alloc_i      (s_alloc),
      .s_alloc_none_i (s_alloc_none),
      .sect_start_o   (sect_start),
      .sect_stop_o    (sect_stop),
      .cur_o          (cur),
      .slot_o         (iss_slot),
      .sect_o         (iss_sect),
      .last_word_o    (last_word),
      .tail_mask_o    (tail_mask),
      .sidx_o         (sidx),
      .piece_fire_o   (piece_fire),
      .piece_beats_o  (piece_beats),
      .last_piece_o   (last_piece),
      .seg_stop_o     (seg_stop),
      .sgl_load_o     (iss_sgl_load),
      .xctl_o         (iss_xctl),
      .x_room_i       (x_room),
      .x_take_o       (x_take),
      .x_ret_o        (x_ret),
      .x_ret_n_o      (x_ret_n),
      .xrd_ctx_o      (xrd_ctx_o),
      .xrd_valid_o    (xrd_valid_o),
      .xrd_ready_i    (xrd_ready_i),
      .xf_idle_i      (xf_idle),
      .xf_active_o    (xf_active),
      .xf_sect_o      (xf_sect),
      .xf_done_i      (xf_done),
      .xf_end_o       (xf_end),
      .xf_poison_i    (xf_poison)
  );

  idn_dma_prog_sec #(
      .CFG       (CFG),
      .mem_rdat_t(mem_rdat_t),
      .buf_req_t (buf_req_t),
      .NPROG     (NPROG),
      .NSEC      (NSEC)
  ) u_sec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .p_fetch_i       (p_fetch_q),
      .p_err_i         (p_err_q),
      .s_alloc_o       (s_alloc),
      .s_alloc_none_o  (s_alloc_none),
      .sect_start_i    (sect_start),
      .prog_i          (cur),
      .slot_i          (iss_slot),
      .sect_i          (iss_sect),
      .last_word_i     (last_word),
      .tail_i          (tail_mask),
      .sidx_i          (sidx),
      .piece_fire_i    (piece_fire),
      .piece_beats_i   (piece_beats),
      .last_piece_i    (last_piece),
      .seg_stop_i      (seg_stop),
      .rd_dat_i        (sec_rd_dat),
      .rd_dat_valid_i  (sec_rd_valid),
      .rd_dat_ready_o  (sec_rd_ready),
      .bufw_req_o      (bufw_req_o),
      .bufw_req_valid_o(bufw_req_valid_o),
      .bufw_req_ready_i(bufw_req_ready_i),
      .enc_job_o       (enc_job_o),
      .enc_job_valid_o (enc_job_valid_o),
      .enc_job_ready_i (enc_job_ready_i),
      .done_o          (sec_done),
      .beat_err_o      (beat_err),
      .beat_err_prog_o (beat_err_prog),
      .land_sect_o     (land_sect)
  );

  idn_dma_prog_free #(
      .NPROG(NPROG)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cand_i         (p_ret_err),
      .head_i         (p_head),
      .total_i        (p_total_q),
      .nxt_slot_o     (walk_nxt_slot),
      .nxt_valid_o    (walk_nxt_valid),
      .nxt_ready_i    (nxt_ready_i),
      .nxt_rsp_i      (nxt_rsp_i),
      .nxt_rsp_valid_i(nxt_rsp_valid_i),
      .iss_busy_i     (iss_lookup_busy),
      .hold_o         (walk_hold),
      .free_o         (free_o),
      .free_valid_o   (free_valid_o),
      .free_ready_i   (free_ready_i),
      .done_o         (walk_done),
      .done_prog_o    (walk_prog),
      .done_ack_i     (ev_drn)
  );

  // ---------------------------------------------------------------------------------------
  // XOR: stream 0 of accumulating programs, parity fill merged with the AXI read data
  // ---------------------------------------------------------------------------------------
  idn_dma_prog_xstr #(
      .CFG   (CFG),
      .NPROG (NPROG),
      .XSECTS((NSEC < 8) ? NSEC : 8)
  ) u_xstr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (fetch_fire),
      .take_idx_i     (p_alloc),
      .p_xacc_i       (p_xacc_q),
      .p_xctl_i       (p_xctl_q),
      .p_err_i        (p_err_q),
      .p_total_i      (p_total_q),
      .end_req_i      (x_end_req),
      .hold_o         (x_hold),
      .x_take_i       (x_take),
      .x_ret_i        (x_ret),
      .x_ret_n_i      (x_ret_n),
      .x_room_o       (x_room),
      .land_fire_i    (bufw_req_valid_o && bufw_req_ready_i),
      .land_prog_i    (beat_err_prog),
      .land_sect_i    (land_sect),
      .land_word_i    (bufw_req_o.word),
      .land_err_i     (beat_err),
      .land_data_i    (bufw_req_o.wdata),
      .xsw_o          (xsw_o),
      .xsw_data_o     (xsw_data_o),
      .xsw_valid_o    (xsw_valid_o),
      .xsw_ready_i    (xsw_ready_i),
      .xpoison_o      (xpoison_o),
      .xpoison_valid_o(xpoison_valid_o),
      .xpoison_ready_i(xpoison_ready_i)
  );

  idn_dma_prog_xfill #(
      .CFG       (CFG),
      .mem_rdat_t(mem_rdat_t),
      .NSEC      (NSEC)
  ) u_xfill (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ro_i         (ro_i),
      .ro_data_i    (ro_data_i),
      .ro_valid_i   (ro_valid_i),
      .ro_ready_o   (ro_ready_o),
      .xrd_fire_i   (xrd_valid_o && xrd_ready_i),
      .xf_end_i     (xf_end),
      .xf_active_i  (xf_active),
      .xf_sect_i    (xf_sect),
      .xf_sidx_i    (sidx),
      .mask_i       (p_fetch_q[cur].sect_mask),
      .xf_done_o    (xf_done),
      .xf_poison_o  (xf_poison),
      .xf_pois_set_o(xf_pois_set),
      .xf_idle_o    (xf_idle),
      .beat_o       (xf_beat),
      .beat_valid_o (xf_beat_valid),
      .beat_ready_i (xf_beat_ready)
  );

  // Landing input: AXI read data and fill beats alternate when both wait; neither ready
  // depends on its own valid.
  assign xf_beat_ready  = sec_rd_ready && (!rd_dat_valid_i || xf_first_q);
  assign rd_dat_ready_o = sec_rd_ready && (!xf_beat_valid || !xf_first_q);
  assign sec_rd_valid   = rd_dat_valid_i || xf_beat_valid;
  assign sec_rd_dat     = (xf_beat_valid && (!rd_dat_valid_i || xf_first_q)) ? xf_beat : rd_dat_i;

  // ---------------------------------------------------------------------------------------
  // Program entry state, completion and events
  // ---------------------------------------------------------------------------------------
  idn_dma_prog_ent #(
      .NPROG(NPROG)
  ) u_ent (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_i           (fetch_i),
      .fetch_valid_i     (fetch_valid_i),
      .fetch_ready_o     (fetch_ready_o),
      .fetch_stop_i      (fetch_stop_i),
      .fetch_fire_o      (fetch_fire),
      .alloc_o           (p_alloc),
      .rel_tag_i         (rel_tag_i),
      .rel_hold_o        (rel_hold_o),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .p_fetch_o         (p_fetch_q),
      .p_err_o           (p_err_q),
      .p_total_o         (p_total_q),
      .p_head_o          (p_head),
      .p_xacc_o          (p_xacc_q),
      .p_xctl_o          (p_xctl_q),
      .cur_i             (cur),
      .sect_start_i      (sect_start),
      .sect_stop_i       (sect_stop),
      .sgl_load_i        (iss_sgl_load),
      .xctl_i            (iss_xctl),
      .pois_set_i        (xf_pois_set),
      .sec_done_i        (sec_done),
      .beat_err_i        (beat_err),
      .beat_err_prog_i   (beat_err_prog),
      .enc_done_i        (enc_done_i),
      .enc_done_valid_i  (enc_done_valid_i),
      .enc_done_ready_o  (enc_done_ready_o),
      .enc_job_tag_i     (enc_job_o.tag),
      .enc_job_valid_i   (enc_job_valid_o),
      .enc_job_ready_i   (enc_job_ready_i),
      .ret_err_o         (p_ret_err),
      .walk_done_i       (walk_done),
      .walk_prog_i       (walk_prog),
      .drained_o         (ev_drn),
      .x_end_req_o       (x_end_req),
      .x_hold_i          (x_hold),
      .prog_ready_tag_o  (prog_ready_tag_o),
      .prog_ready_valid_o(prog_ready_valid_o),
      .prog_ready_err_o  (prog_ready_err_o),
      .ev_o              (ev_o),
      .ev_valid_o        (ev_valid_o),
      .ev_ready_i        (ev_ready_i)
  );

  // The chain free requests the lookup port only while the issuer has nothing outstanding.
  assign nxt_valid_o = walk_nxt_valid || iss_nxt_valid;
  assign nxt_slot_o  = walk_nxt_valid ? walk_nxt_slot : iss_nxt_slot;


`ifndef SYNTHESIS
  a_nxt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_valid_o && !nxt_ready_i |=> nxt_valid_o && $stable(
      nxt_slot_o
  ))
  else $error("idn_dma_prog: lookup not held");
  a_nxt_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(walk_nxt_valid && iss_nxt_valid))
  else $error("idn_dma_prog: chain free and issuer on the lookup port at once");
  a_xrd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xrd_valid_o && !xrd_ready_i |=> xrd_valid_o && $stable(
      xrd_ctx_o
  ))
  else $error("idn_dma_prog: context read request not held");
  a_land_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_dat_valid_i && rd_dat_ready_o && xf_beat_valid && xf_beat_ready))
  else $error("idn_dma_prog: AXI beat and fill beat taken in one cycle");
`endif

endmodule

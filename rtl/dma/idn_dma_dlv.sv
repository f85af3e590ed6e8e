// idn_dma_dlv: read delivery of the DMA (buffer slots to host memory, slot frees).
// Function: each accepted idn_deliver_t takes a delivery entry (NDLV). The issuer
//   (idn_dma_dlv_iss) serves the entries in arrival order and issues one AXI write per
//   scatter segment piece, each with a write-data job for the generator (idn_dma_dlv_wdat:
//   slot words through the buffer read port, or all ones for an erased sector; raw sectors
//   write A(t) bytes). When all write responses of an entry are back, the slot is freed
//   (prog = 0) and IDN_DEV_DELIVERED reported. A write error reports IDN_DEV_AXI_ERR once
//   for the tag; every busy entry of the tag (and one accepted while an entry of the tag is
//   in error) stops issuing, frees its slot without DELIVERED, and the last one to retire
//   reports IDN_DEV_DRAINED; an abort likewise without the AXI error event. A delivery
//   accepted while its tag is stopped (idn_dma_stop) starts in error. A release takes no
//   entry: it ends the tag's stop state and waits in a four-entry release queue, answered
//   in order by IDN_DEV_RELEASED once no entry of its tag is busy and the program path holds
//   nothing of it. XOR: accumulating sectors are copied to stream 1 (idn_dma_dlv_xstr, a
//   sector of credit taken first), accumulate-only ones only there; an entry retires once
//   its stream words left that FIFO, and an accumulating one in error poisons its context.
// Latency: about 8 cycles plus the scatter-list lookup to issue a sector; one data beat per
//   cycle, buffer read latency hidden by the credits; free and event 1 cycle after the last
//   write response (and after the entry's last stream word left the stream FIFO).
// Handshakes: valid/ready on every port; buffer read data and sgl responses without ready.
module idn_dma_dlv #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type mem_req_t = logic,
    parameter type mem_wdat_t = logic,
    parameter type mem_wrsp_t = logic,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    parameter int unsigned NDLV = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Deliveries from the recovery engine
    input  idn_pkg::idn_deliver_t                     dlv_i,
    input  logic                                      dlv_valid_i,
    output logic                                      dlv_ready_o,
    // Stop state of the tag: dlv_stop_i for dlv_i.tag; first write errors and releases
    input  logic                                      dlv_stop_i,
    output logic                                      err_valid_o,
    output idn_pkg::idn_tag_t                         err_tag_o,
    output logic                                      rel_valid_o,
    output idn_pkg::idn_tag_t                         rel_tag_o,
    // Tag of the release waiting for its RELEASED (head of the release queue); the program
    // path holds a program or an event of it: RELEASED waits
    output idn_pkg::idn_tag_t                         rel_head_tag_o,
    input  logic                                      rel_hold_i,
    // Scatter-list lookup
    output idn_pkg::idn_tag_t                         sgl_tag_o,
    output logic                                      sgl_valid_o,
    input  logic                                      sgl_ready_i,
    input  idn_pkg::idn_sgl_t                         sgl_i,
    input  logic                                      sgl_valid_i,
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
    // Slot frees
    output idn_pkg::idn_free_req_t                    free_o,
    output logic                                      free_valid_o,
    input  logic                                      free_ready_i,
    // Events to the recovery engine
    output idn_pkg::idn_dma_ev_t                      ev_o,
    output logic                                      ev_valid_o,
    input  logic                                      ev_ready_i,
    // Abort by tag
    input  logic                                      abort_valid_i,
    input  idn_pkg::idn_tag_t                         abort_tag_i,
    // XOR engine stream 1 and poison
    output idn_pkg::idn_xor_sw_t                      xsw_o,
    output logic                     [CFG.AXI_DW-1:0] xsw_data_o,
    output logic                                      xsw_valid_o,
    input  logic                                      xsw_ready_i,
    output idn_pkg::idn_xor_poison_t                  xpoison_o,
    output logic                                      xpoison_valid_o
);

  import idn_pkg::*;

  // Status outputs of a FIFO sized so that it never fills, and its count.
  logic                        unused_order_ready;
  logic [$clog2(NDLV + 1)-1:0] unused_order_count;

  localparam int unsigned WB = CFG.AXI_DW / 8;
  localparam int unsigned S = CFG.SECTOR_BYTES;
  localparam int unsigned DW_ = $clog2(NDLV);
  localparam int unsigned WW = IDN_BWORD_W;
  localparam int unsigned PC_W = 5;  // pieces of one sector (at most IDN_SEGS)

  typedef logic [WW-1:0] word_t;
  typedef logic [DW_-1:0] didx_t;
  typedef logic [PC_W-1:0] pcnt_t;
  typedef logic [WB-1:0] bmask_t;

  if ((WB > IDN_SEG_UNIT) || (S % IDN_SEG_UNIT != 0)) begin : g_unit_check
    $fatal(1, "idn_dma_dlv: words wider than 64 bytes or sectors not in 64-byte units");
  end
  if (NDLV < 2) begin : g_ndlv_check
    $fatal(1, "idn_dma_dlv: at least two entries");
  end

  // ---------------------------------------------------------------------------------------
  // Delivery entries
  // ---------------------------------------------------------------------------------------
  logic [NDLV-1:0] d_busy_q;
  idn_deliver_t [NDLV-1:0] d_info_q;
  logic [NDLV-1:0] d_err_q;
  logic [NDLV-1:0] d_axi_pend_q;
  logic [NDLV-1:0] d_issue_end_q;
  pcnt_t [NDLV-1:0] d_pieces_q;
  pcnt_t [NDLV-1:0] d_rsp_q;
  logic [NDLV-1:0] d_x_q;  // the entry's sector accumulates
  logic [NDLV-1:0][IDN_XCTX_W-1:0] d_xctx_q;
  logic [NDLV-1:0] d_xjob_q;  // an accumulate-only job still reads the slot
  logic [NDLV-1:0] d_xlw_q;  // its word with last reached the stream FIFO
  logic [NDLV-1:0] x_held;  // a stream word of the entry is still in the stream FIFO

  didx_t d_alloc;
  logic d_alloc_none;
  logic dlv_fire;
  logic [NDLV-1:0] tag_err_new;  // busy entries of the new delivery's tag in error
  logic new_err;  // the delivery accepted now starts in error

  idn_lzc #(
      .WIDTH(NDLV)
  ) u_alloc (
      .in_i   (~d_busy_q),
      .cnt_o  (d_alloc),
      .empty_o(d_alloc_none)
  );

  // Releases take no entry: a queue of tags, answered in order. A release is accepted while
  // the queue has room, whatever the delivery entries hold, so a release waiting for its
  // tag's entries never holds the deliveries of other tags. No delivery of a released tag
  // follows its release before RELEASED (the recovery engine completes the command only
  // after RELEASED), so the head's busy entries are those accepted before it.
  localparam int unsigned RELQ = 4;

  logic                          rel_v_q;  // queue not empty: the head waits for RELEASED
  idn_tag_t                      rel_tag_q;  // head of the queue
  logic                          rel_fire;
  logic                          relq_ready;
  logic     [$clog2(RELQ+1)-1:0] relq_cnt;
  logic                          do_rel;

  assign dlv_ready_o    = dlv_i.stop_end ? relq_ready : !d_alloc_none;
  assign dlv_fire       = dlv_valid_i && dlv_ready_o && !dlv_i.stop_end;
  assign rel_fire       = dlv_valid_i && dlv_ready_o && dlv_i.stop_end;
  assign rel_valid_o    = rel_fire;
  assign rel_tag_o      = dlv_i.tag;
  assign rel_head_tag_o = rel_tag_q;

  idn_fifo #(
      .T    (idn_tag_t),
      .DEPTH(RELQ)
  ) u_relq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rel_fire),
      .in_ready_o (relq_ready),
      .in_data_i  (dlv_i.tag),
      .out_valid_o(rel_v_q),
      .out_ready_i(do_rel),
      .out_data_o (rel_tag_q),
      .count_o    (relq_cnt)
  );

  always_comb begin
    for (int i = 0; i < NDLV; i++) begin
      tag_err_new[i] = d_busy_q[i] && d_err_q[i] && (d_info_q[i].tag == dlv_i.tag);
    end
  end

  logic  ord_valid;
  logic  ord_pop;
  didx_t ord_idx;

  idn_fifo #(
      .T    (didx_t),
      .DEPTH(NDLV)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dlv_fire),
      .in_ready_o (unused_order_ready),
      .in_data_i  (d_alloc),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_pop),
      .out_data_o (ord_idx),
      .count_o    (unused_order_count)
  );

  // ---------------------------------------------------------------------------------------
  // Issuer and write-data generator
  // ---------------------------------------------------------------------------------------
  logic                         job_valid;
  logic                         job_ready;
  idn_slot_t                    job_slot;
  word_t                        job_woff;
  word_t                        job_beats;
  word_t                        job_last_w;
  bmask_t                       job_tail;
  logic                         job_erased;
  logic                         job_x;
  logic                         job_xonly;
  logic        [IDN_XCTX_W-1:0] job_xctx;
  idn_sect_t                    job_xsect;
  logic                         job_xlast;
  didx_t                        job_ent;
  logic                         x_set;
  logic                         x_en;
  logic        [IDN_XCTX_W-1:0] x_ctx;
  logic                         x_room;
  logic                         x_take;
  logic                         x_ret;
  word_t                        x_ret_n;
  logic                         sw_push;
  idn_xor_sw_t                  sw;
  logic        [CFG.AXI_DW-1:0] sw_data;
  logic                         x_jdone;
  logic                         x_lastw;
  didx_t                        x_ent;
  didx_t                        cur;
  logic                         piece_fire;
  logic                         issue_end;

  idn_dma_dlv_iss #(
      .CFG      (CFG),
      .mem_req_t(mem_req_t),
      .NDLV     (NDLV)
  ) u_iss (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ord_valid_i   (ord_valid),
      .ord_idx_i     (ord_idx),
      .ord_pop_o     (ord_pop),
      .d_info_i      (d_info_q),
      .d_err_i       (d_err_q),
      .sgl_tag_o     (sgl_tag_o),
      .sgl_valid_o   (sgl_valid_o),
      .sgl_ready_i   (sgl_ready_i),
      .sgl_i         (sgl_i),
      .sgl_valid_i   (sgl_valid_i),
      .wr_req_o      (wr_req_o),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready),
      .job_slot_o    (job_slot),
      .job_woff_o    (job_woff),
      .job_beats_o   (job_beats),
      .job_last_w_o  (job_last_w),
      .job_tail_o    (job_tail),
      .job_erased_o  (job_erased),
      .cur_o         (cur),
      .piece_fire_o  (piece_fire),
      .issue_end_o   (issue_end),
      .x_set_o       (x_set),
      .x_en_o        (x_en),
      .x_ctx_o       (x_ctx),
      .x_room_i      (x_room),
      .x_take_o      (x_take),
      .x_ret_o       (x_ret),
      .x_ret_n_o     (x_ret_n),
      .job_x_o       (job_x),
      .job_xonly_o   (job_xonly),
      .job_xctx_o    (job_xctx),
      .job_xsect_o   (job_xsect),
      .job_xlast_o   (job_xlast),
      .job_ent_o     (job_ent)
  );

  idn_dma_dlv_wdat #(
      .CFG       (CFG),
      .mem_wdat_t(mem_wdat_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t),
      .NDLV      (NDLV)
  ) u_wdat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_slot_i      (job_slot),
      .job_woff_i      (job_woff),
      .job_beats_i     (job_beats),
      .job_last_w_i    (job_last_w),
      .job_tail_i      (job_tail),
      .job_erased_i    (job_erased),
      .job_x_i         (job_x),
      .job_xonly_i     (job_xonly),
      .job_xctx_i      (job_xctx),
      .job_xsect_i     (job_xsect),
      .job_xlast_i     (job_xlast),
      .job_ent_i       (job_ent),
      .bufr_req_o      (bufr_req_o),
      .bufr_req_valid_o(bufr_req_valid_o),
      .bufr_req_ready_i(bufr_req_ready_i),
      .bufr_rsp_i      (bufr_rsp_i),
      .bufr_rsp_valid_i(bufr_rsp_valid_i),
      .wr_dat_o        (wr_dat_o),
      .wr_dat_valid_o  (wr_dat_valid_o),
      .wr_dat_ready_i  (wr_dat_ready_i),
      .sw_push_o       (sw_push),
      .sw_o            (sw),
      .sw_data_o       (sw_data),
      .x_jdone_o       (x_jdone),
      .x_lastw_o       (x_lastw),
      .x_ent_o         (x_ent)
  );

  // ---------------------------------------------------------------------------------------
  // XOR stream FIFO and its credits
  // ---------------------------------------------------------------------------------------
  idn_dma_dlv_xstr #(
      .CFG (CFG),
      .NDLV(NDLV)
  ) u_xstr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .x_take_i   (x_take),
      .x_ret_i    (x_ret),
      .x_ret_n_i  (x_ret_n),
      .x_room_o   (x_room),
      .sw_push_i  (sw_push),
      .sw_i       (sw),
      .sw_data_i  (sw_data),
      .sw_ent_i   (x_ent),
      .held_o     (x_held),
      .xsw_o      (xsw_o),
      .xsw_data_o (xsw_data_o),
      .xsw_valid_o(xsw_valid_o),
      .xsw_ready_i(xsw_ready_i)
  );

  // ---------------------------------------------------------------------------------------
  // Write responses, errors, retire
  // ---------------------------------------------------------------------------------------
  didx_t                    rsp_idx;
  idn_tag_t                 rsp_tag;
  logic          [NDLV-1:0] rsp_tag_hit;
  logic          [NDLV-1:0] abort_hit;
  logic                     rsp_err_first;
  logic          [NDLV-1:0] d_retire;
  didx_t                    ret_idx;
  logic                     ret_none;
  didx_t                    axi_idx;
  logic                     axi_none;
  logic                     free_v_q;
  idn_free_req_t            free_q;
  logic                     ev_v_q;
  idn_dma_ev_t              ev_q;
  logic                     out_free;
  logic                     do_axi;
  logic                     do_ret;
  logic          [NDLV-1:0] same_tag_busy;
  logic                     ret_last;
  logic                     ret_inherit;

  assign rsp_idx        = didx_t'(wr_rsp_i.ctx);
  assign rsp_tag        = d_info_q[rsp_idx].tag;
  assign wr_rsp_ready_o = 1'b1;

  always_comb begin
    for (int i = 0; i < NDLV; i++) begin
      rsp_tag_hit[i] = d_busy_q[i] && (d_info_q[i].tag == rsp_tag);
      abort_hit[i] = abort_valid_i && d_busy_q[i] && (d_info_q[i].tag == abort_tag_i);
      d_retire[i]    = d_busy_q[i] && d_issue_end_q[i] && !d_axi_pend_q[i]
                       && (d_rsp_q[i] == d_pieces_q[i]) && !d_xjob_q[i] && !x_held[i];
    end
  end

  // The first error of a tag: no busy entry of the tag is in error yet.
  assign rsp_err_first = wr_rsp_valid_i && wr_rsp_i.err && ((rsp_tag_hit & d_err_q) == '0);

  // A delivery accepted now starts in error when an entry of its tag is in error or its tag
  // meets an abort or a first write error in this cycle.
  assign new_err = (tag_err_new != '0) || (abort_valid_i && (abort_tag_i == dlv_i.tag))
                   || (rsp_err_first && (rsp_tag == dlv_i.tag)) || dlv_stop_i;
  assign err_valid_o = rsp_err_first;
  assign err_tag_o = rsp_tag;

  idn_lzc #(
      .WIDTH(NDLV)
  ) u_ret_pick (
      .in_i   (d_retire),
      .cnt_o  (ret_idx),
      .empty_o(ret_none)
  );

  idn_lzc #(
      .WIDTH(NDLV)
  ) u_axi_pick (
      .in_i   (d_axi_pend_q),
      .cnt_o  (axi_idx),
      .empty_o(axi_none)
  );

  always_comb begin
    for (int i = 0; i < NDLV; i++) begin
      same_tag_busy[i] = d_busy_q[i] && (didx_t'(i) != ret_idx)
                         && (d_info_q[i].tag == d_info_q[ret_idx].tag);
    end
  end

  // A delivery accepted in this cycle inherits the error (tag_err_new sees the retiring entry)
  // and is then the last of the tag: it reports DRAINED, so DRAINED comes once per error.
  assign ret_inherit = dlv_fire && d_err_q[ret_idx] && (dlv_i.tag == d_info_q[ret_idx].tag);
  assign ret_last    = (same_tag_busy == '0) && !ret_inherit;

  // Free and event are registered; a retire waits until both registers are free, and AXI
  // error events go first.
  // RELEASED comes last: after the events of every entry of the tag (an entry's event is in
  // the event register before the entry stops being busy).
  logic [NDLV-1:0] rel_busy;

  always_comb begin
    for (int i = 0; i < NDLV; i++) begin
      rel_busy[i] = d_busy_q[i] && (d_info_q[i].tag == rel_tag_q);
    end
  end

  assign out_free = (!free_v_q || free_ready_i) && (!ev_v_q || ev_ready_i);
  assign do_axi   = out_free && !axi_none;
  assign do_ret   = out_free && axi_none && !ret_none;
  assign do_rel   = out_free && axi_none && ret_none && rel_v_q && (rel_busy == '0) && !rel_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_v_q <= 1'b0;
      ev_v_q   <= 1'b0;
    end else begin
      if (do_ret) begin
        free_v_q <= 1'b1;
      end else if (free_ready_i) begin
        free_v_q <= 1'b0;
      end
      if (do_axi || (do_ret && (!d_err_q[ret_idx] || ret_last)) || do_rel) begin
        ev_v_q <= 1'b1;
      end else if (ev_ready_i) begin
        ev_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_ret) begin
      free_q.slot <= d_info_q[ret_idx].slot;
      free_q.prog <= 1'b0;
    end
    if (do_axi) begin
      ev_q.ev   <= IDN_DEV_AXI_ERR;
      ev_q.tag  <= d_info_q[axi_idx].tag;
      ev_q.sect <= d_info_q[axi_idx].sect;
    end else if (do_ret) begin
      ev_q.ev   <= d_err_q[ret_idx] ? IDN_DEV_DRAINED : IDN_DEV_DELIVERED;
      ev_q.tag  <= d_info_q[ret_idx].tag;
      ev_q.sect <= d_info_q[ret_idx].sect;
    end else if (do_rel) begin
      ev_q.ev   <= IDN_DEV_RELEASED;
      ev_q.tag  <= rel_tag_q;
      ev_q.sect <= '0;
    end
  end

  // XOR poison of a retiring accumulating entry in error (one retire per cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xpoison_valid_o <= 1'b0;
      xpoison_o       <= '0;
    end else begin
      xpoison_valid_o  <= do_ret && d_x_q[ret_idx] && d_err_q[ret_idx];
      xpoison_o.ctx    <= d_xctx_q[ret_idx];
      xpoison_o.cancel <= d_info_q[ret_idx].xlast && !d_xlw_q[ret_idx];
      xpoison_o.done   <= 1'b0;
      xpoison_o.clean  <= 1'b0;
    end
  end

  assign free_o       = free_q;
  assign free_valid_o = free_v_q;
  assign ev_o         = ev_q;
  assign ev_valid_o   = ev_v_q;

  // Entry flags. An entry taken in this cycle gets fresh flags; the flags of a retired entry
  // are overwritten when it is taken again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_busy_q      <= '0;
      d_err_q       <= '0;
      d_axi_pend_q  <= '0;
      d_issue_end_q <= '0;
      d_x_q         <= '0;
      d_xctx_q      <= '0;
      d_xjob_q      <= '0;
      d_xlw_q       <= '0;
    end else begin
      for (int i = 0; i < NDLV; i++) begin
        if (dlv_fire && (d_alloc == didx_t'(i))) begin
          d_busy_q[i]      <= 1'b1;
          d_err_q[i]       <= new_err;
          d_axi_pend_q[i]  <= 1'b0;
          d_issue_end_q[i] <= 1'b0;
          d_x_q[i]         <= 1'b0;
          d_xjob_q[i]      <= 1'b0;
          d_xlw_q[i]       <= 1'b0;
        end else begin
          if (x_set && (cur == didx_t'(i))) begin
            d_x_q[i]    <= x_en;
            d_xctx_q[i] <= x_ctx;
          end
          if (job_valid && job_xonly && (cur == didx_t'(i))) begin
            d_xjob_q[i] <= 1'b1;
          end else if (x_jdone && (x_ent == didx_t'(i))) begin
            d_xjob_q[i] <= 1'b0;
          end
          if (x_lastw && (x_ent == didx_t'(i))) begin
            d_xlw_q[i] <= 1'b1;
          end
          if (issue_end && (cur == didx_t'(i))) begin
            d_issue_end_q[i] <= 1'b1;
          end
          if (abort_hit[i] || (rsp_err_first && rsp_tag_hit[i])) begin
            d_err_q[i] <= 1'b1;
          end
          if (rsp_err_first && (rsp_idx == didx_t'(i))) begin
            d_axi_pend_q[i] <= 1'b1;
          end else if (do_axi && (axi_idx == didx_t'(i))) begin
            d_axi_pend_q[i] <= 1'b0;
          end
          if (do_ret && (ret_idx == didx_t'(i))) begin
            d_busy_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dlv_fire) begin
      d_info_q[d_alloc]   <= dlv_i;
      d_pieces_q[d_alloc] <= '0;
      d_rsp_q[d_alloc]    <= '0;
    end
    if (piece_fire) begin
      d_pieces_q[cur] <= d_pieces_q[cur] + pcnt_t'(1);
    end
    if (wr_rsp_valid_i) begin
      d_rsp_q[rsp_idx] <= d_rsp_q[rsp_idx] + pcnt_t'(1);
    end
  end

`ifndef SYNTHESIS
  a_dlv_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dlv_valid_i && !dlv_ready_o |=> dlv_valid_i && $stable(
      dlv_i
  ))
  else $error("idn_dma_dlv: delivery dropped or changed while waiting");
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ))
  else $error("idn_dma_dlv: free not held");
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o
  ))
  else $error("idn_dma_dlv: event not held");
  a_release_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_fire |-> relq_ready)
  else $error("idn_dma_dlv: release accepted without room in the release queue");
  a_release_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(relq_cnt) <= RELQ)
  else $error("idn_dma_dlv: release queue count out of range");
  a_sgl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sgl_valid_o && !sgl_ready_i |=> sgl_valid_o && $stable(
      sgl_tag_o
  ))
  else $error("idn_dma_dlv: scatter-list request not held");
  a_rsp_entry_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i |-> d_busy_q[rsp_idx] && (d_rsp_q[rsp_idx] != d_pieces_q[rsp_idx]))
  else $error("idn_dma_dlv: write response for no outstanding request");
  a_pieces_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) piece_fire |-> d_pieces_q[cur] != '1)
  else $error("idn_dma_dlv: too many pieces for one sector");
  a_issue_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    piece_fire || issue_end |-> d_busy_q[cur] && !d_issue_end_q[cur])
  else $error("idn_dma_dlv: issue for an idle or ended delivery entry");
  // The end of an accumulating delivery (its retire, and so the poison and the recovery
  // engine's completion after it) comes after its stream words: none is pushed in the cycle
  // of its retire (the held count, registered, would miss it).
  a_ret_after_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_ret |-> !(sw_push && (x_ent == ret_idx)))
  else $error("idn_dma_dlv: delivery entry retired before its stream words left");
`endif

endmodule

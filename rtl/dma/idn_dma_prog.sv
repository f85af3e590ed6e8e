// idn_dma_prog: program data fetch of the DMA (host memory to buffer slots, encode jobs).
// Function: each accepted idn_prog_fetch_t takes a program entry (NPROG); the issuer
//   (idn_dma_prog_iss) serves the entries in arrival order and issues the AXI reads, one
//   sector entry (idn_dma_prog_sec, NSEC) per sector. Returned beats go straight to their slot
//   word (any order across requests). A sector whose words have all landed queues an encode
//   job (raw: done at once). When every sector of the program is encoded (encode dones are
//   matched by tag), prog_ready pulses and IDN_DEV_PROG_READY is reported. An AXI read error
//   (IDN_DEV_AXI_ERR, once) or an abort stops the issue for the tag; once what is outstanding
//   (reads and encode jobs) has returned, the chain is freed (idn_dma_prog_free), then
//   prog_ready pulses with prog_ready_err_o and IDN_DEV_DRAINED is reported. A re-encode
//   fetch (copyback: reenc) looks up no scatter list and reads nothing: each sector queues its
//   encode job at once; with discard it is taken in error (chain freed, DRAINED).
// Latency: about 6 cycles per sector and 3 per further piece to issue; AXI reads run in
//   parallel up to the master's limit; prog_ready 2 cycles after the last encode done. The
//   chain free takes about 4 cycles per slot.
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
    input  idn_pkg::idn_tag_t        abort_tag_i
);

  import idn_pkg::*;

  // Only the tag of an encode done is used (programs are matched by tag).
  idn_enc_done_t unused_enc_done;
  assign unused_enc_done = enc_done_i;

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

  if ((WB > IDN_SEG_UNIT) || (S % IDN_SEG_UNIT != 0)) begin : g_unit_check
    $fatal(1, "idn_dma_prog: words wider than 64 bytes or sectors not in 64-byte units");
  end
  if ((NPROG < 2) || (NSEC < 2)) begin : g_entries_check
    $fatal(1, "idn_dma_prog: at least two entries each");
  end

  // ---------------------------------------------------------------------------------------
  // Program entries
  // ---------------------------------------------------------------------------------------
  logic            [NPROG-1:0] p_busy_q;
  idn_prog_fetch_t [NPROG-1:0] p_fetch_q;
  cnt_t            [NPROG-1:0] p_total_q;
  cnt_t            [NPROG-1:0] p_issued_q;
  cnt_t            [NPROG-1:0] p_done_q;
  logic            [NPROG-1:0] p_issue_end_q;
  logic            [NPROG-1:0] p_err_q;
  logic            [NPROG-1:0] p_axi_pend_q;
  idn_slot_t       [NPROG-1:0] p_head;

  pidx_t                       p_alloc;
  logic                        p_alloc_none;
  logic                        fetch_fire;
  logic                        fetch_abort;  // the fetch accepted with an abort of its tag
  logic                        fetch_discard;  // a copyback's discard: taken in error
  logic            [      5:0] fetch_cnt;

  idn_lzc #(
      .WIDTH(NPROG)
  ) u_p_alloc (
      .in_i   (~p_busy_q),
      .cnt_o  (p_alloc),
      .empty_o(p_alloc_none)
  );

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_fetch_cnt (
      .in_i (fetch_i.sect_mask),
      .cnt_o(fetch_cnt)
  );

  assign fetch_ready_o = !p_alloc_none;
  assign fetch_fire    = fetch_valid_i && fetch_ready_o;
  // A fetch of a stopped tag (aborted while its program waited for slots) fetches nothing:
  // it frees its chain and ends with DRAINED and prog_ready_err.
  assign fetch_abort   = (abort_valid_i && (abort_tag_i == fetch_i.tag)) || fetch_stop_i;
  // A discard fetch takes the same path: no sector, chain freed, DRAINED and prog_ready_err.
  assign fetch_discard = fetch_i.reenc && fetch_i.discard;

  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      p_head[p] = p_fetch_q[p].head_slot;
    end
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
      .seg_stop_o     (seg_stop)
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
      .rd_dat_i        (rd_dat_i),
      .rd_dat_valid_i  (rd_dat_valid_i),
      .rd_dat_ready_o  (rd_dat_ready_o),
      .bufw_req_o      (bufw_req_o),
      .bufw_req_valid_o(bufw_req_valid_o),
      .bufw_req_ready_i(bufw_req_ready_i),
      .enc_job_o       (enc_job_o),
      .enc_job_valid_o (enc_job_valid_o),
      .enc_job_ready_i (enc_job_ready_i),
      .done_o          (sec_done),
      .beat_err_o      (beat_err),
      .beat_err_prog_o (beat_err_prog)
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

  // The chain free requests the lookup port only while the issuer has nothing outstanding.
  assign nxt_valid_o = walk_nxt_valid || iss_nxt_valid;
  assign nxt_slot_o  = walk_nxt_valid ? walk_nxt_slot : iss_nxt_slot;

  // ---------------------------------------------------------------------------------------
  // Program entry state, completion and events
  // ---------------------------------------------------------------------------------------
  logic        [NPROG-1:0] enc_done_hit;
  logic        [NPROG-1:0] abort_hit;
  logic        [NPROG-1:0] p_retire;
  logic        [NPROG-1:0] p_ret_ok;
  pidx_t                   ret_idx;
  logic                    ret_none;
  pidx_t                   axi_idx;
  logic                    axi_none;
  logic                    ev_v_q;
  idn_dma_ev_t             ev_q;
  logic                    ev_free;
  logic                    ev_axi;
  logic                    ev_ret;
  logic                    beat_err_first;

  // The first error beat of a program not yet in error queues its AXI error event.
  assign beat_err_first = beat_err && !p_err_q[beat_err_prog];

  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      enc_done_hit[p] = enc_done_valid_i && p_busy_q[p] && (p_fetch_q[p].tag == enc_done_i.tag);
      abort_hit[p] = abort_valid_i && p_busy_q[p] && (p_fetch_q[p].tag == abort_tag_i);
      // Retire when nothing is outstanding: every sector issued (or the issue stopped by an
      // error or abort) has landed and been encoded or discarded.
      p_retire[p]     = p_busy_q[p] && p_issue_end_q[p] && !p_axi_pend_q[p]
                        && (p_done_q[p] == p_issued_q[p])
                        && (p_err_q[p] || (p_issued_q[p] == p_total_q[p]));
    end
  end

  // A program in error retires through the chain free.
  assign p_ret_ok = p_retire & ~p_err_q;
  assign p_ret_err = p_retire & p_err_q;

  assign enc_done_ready_o = 1'b1;

  idn_lzc #(
      .WIDTH(NPROG)
  ) u_ret_pick (
      .in_i   (p_ret_ok),
      .cnt_o  (ret_idx),
      .empty_o(ret_none)
  );

  idn_lzc #(
      .WIDTH(NPROG)
  ) u_axi_pick (
      .in_i   (p_axi_pend_q),
      .cnt_o  (axi_idx),
      .empty_o(axi_none)
  );

  // Events: AXI error events go first (a retire waits for its entry's error event), then the
  // end of a chain free, then a program ready.
  assign ev_free = !ev_v_q || ev_ready_i;
  assign ev_axi  = ev_free && !axi_none;
  assign ev_drn  = ev_free && axi_none && walk_done;
  assign ev_ret  = ev_free && axi_none && !walk_done && !ret_none;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_v_q <= 1'b0;
    end else if (ev_axi || ev_drn || ev_ret) begin
      ev_v_q <= 1'b1;
    end else if (ev_ready_i) begin
      ev_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_axi) begin
      ev_q.ev   <= IDN_DEV_AXI_ERR;
      ev_q.tag  <= p_fetch_q[axi_idx].tag;
      ev_q.sect <= '0;
    end else if (ev_drn) begin
      ev_q.ev   <= IDN_DEV_DRAINED;
      ev_q.tag  <= p_fetch_q[walk_prog].tag;
      ev_q.sect <= '0;
    end else if (ev_ret) begin
      ev_q.ev   <= IDN_DEV_PROG_READY;
      ev_q.tag  <= p_fetch_q[ret_idx].tag;
      ev_q.sect <= '0;
    end
  end

  assign ev_o       = ev_q;
  assign ev_valid_o = ev_v_q;

  // A release of a tag is answered only after this path's last event of it.
  logic [NPROG-1:0] rel_busy;
  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      rel_busy[p] = p_busy_q[p] && (p_fetch_q[p].tag == rel_tag_i);
    end
  end
  assign rel_hold_o = (rel_busy != '0) || (ev_v_q && (ev_q.tag == rel_tag_i));

  // The scheduler pulse goes with the PROG_READY or DRAINED event.
  logic     pr_v_q;
  logic     pr_err_q;
  idn_tag_t pr_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pr_v_q <= 1'b0;
    end else begin
      pr_v_q <= ev_ret || ev_drn;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_drn) begin
      pr_tag_q <= p_fetch_q[walk_prog].tag;
      pr_err_q <= 1'b1;
    end else if (ev_ret) begin
      pr_tag_q <= p_fetch_q[ret_idx].tag;
      pr_err_q <= 1'b0;
    end
  end

  assign prog_ready_tag_o   = pr_tag_q;
  assign prog_ready_valid_o = pr_v_q;
  assign prog_ready_err_o   = pr_err_q;

  // Entry flags. An entry taken in this cycle starts clean unless its tag is aborted in the
  // same cycle; the flags of a retired entry are overwritten when it is taken again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_busy_q      <= '0;
      p_issue_end_q <= '0;
      p_err_q       <= '0;
      p_axi_pend_q  <= '0;
    end else begin
      for (int p = 0; p < NPROG; p++) begin
        if (fetch_fire && (p_alloc == pidx_t'(p))) begin
          p_busy_q[p]      <= 1'b1;
          p_issue_end_q[p] <= 1'b0;
          p_err_q[p]       <= fetch_abort || fetch_discard;
          p_axi_pend_q[p]  <= 1'b0;
        end else begin
          if (sect_stop && (cur == pidx_t'(p))) begin
            p_issue_end_q[p] <= 1'b1;
          end
          if (abort_hit[p] || (beat_err_first && (beat_err_prog == pidx_t'(p)))) begin
            p_err_q[p] <= 1'b1;
          end
          if (beat_err_first && (beat_err_prog == pidx_t'(p))) begin
            p_axi_pend_q[p] <= 1'b1;
          end else if (ev_axi && (axi_idx == pidx_t'(p))) begin
            p_axi_pend_q[p] <= 1'b0;
          end
          if ((ev_drn && (walk_prog == pidx_t'(p))) || (ev_ret && (ret_idx == pidx_t'(p)))) begin
            p_busy_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_fire) begin
      p_fetch_q[p_alloc]  <= fetch_i;
      p_total_q[p_alloc]  <= cnt_t'(fetch_cnt);
      p_issued_q[p_alloc] <= '0;
      p_done_q[p_alloc]   <= '0;
    end
    if (sect_start) begin
      p_issued_q[cur] <= p_issued_q[cur] + cnt_t'(1);
    end
    for (int p = 0; p < NPROG; p++) begin
      if (enc_done_hit[p] || sec_done[p]) begin
        p_done_q[p] <= p_done_q[p] + cnt_t'(enc_done_hit[p]) + cnt_t'(sec_done[p]);
      end
    end
  end

`ifndef SYNTHESIS
  // A tag has one program fetch at a time.
  logic [NPROG-1:0] fetch_tag_hit;
  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      fetch_tag_hit[p] = (p_fetch_q[p].tag == fetch_i.tag);
    end
  end

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_i && !fetch_ready_o |=> fetch_valid_i && $stable(
      fetch_i
  ))
  else $error("idn_dma_prog: program fetch dropped or changed while waiting");
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o
  ))
  else $error("idn_dma_prog: event not held");
  a_nxt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_valid_o && !nxt_ready_i |=> nxt_valid_o && $stable(
      nxt_slot_o
  ))
  else $error("idn_dma_prog: lookup not held");
  a_nxt_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(walk_nxt_valid && iss_nxt_valid))
  else $error("idn_dma_prog: chain free and issuer on the lookup port at once");
  a_enc_done_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_done_valid_i |-> $onehot(
      enc_done_hit
  ))
  else $error("idn_dma_prog: encode done for no program entry");
  a_done_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (enc_done_hit | sec_done) != '0 |-> (p_busy_q & (enc_done_hit | sec_done)) != '0)
  else $error("idn_dma_prog: sector done for an idle program entry");
  a_fetch_tag_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_fire |-> !(|(p_busy_q & fetch_tag_hit)))
  else $error("idn_dma_prog: program fetch for a tag already fetching");
  a_pr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ev_ret && ev_drn))
  else $error("idn_dma_prog: two program ready pulses at once");

  // Re-encode: encode jobs accepted per entry (matched by tag) never exceed its selected
  // sectors and equal them when it retires without error; a fetch with discard has reenc,
  // and a re-encode is never raw.
  cnt_t [NPROG-1:0] sim_enc_cnt_q;
  logic [NPROG-1:0] sim_enc_hit;
  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      sim_enc_hit[p] = enc_job_valid_o && enc_job_ready_i && p_busy_q[p]
                       && (p_fetch_q[p].tag == enc_job_o.tag);
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_enc_cnt_q <= '0;
    end else begin
      for (int p = 0; p < NPROG; p++) begin
        if (fetch_fire && (p_alloc == pidx_t'(p))) begin
          sim_enc_cnt_q[p] <= '0;
        end else if (sim_enc_hit[p]) begin
          sim_enc_cnt_q[p] <= sim_enc_cnt_q[p] + cnt_t'(1);
        end
      end
    end
  end
  logic [NPROG-1:0] sim_enc_over;
  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      sim_enc_over[p] = sim_enc_hit[p] && p_fetch_q[p].reenc && (sim_enc_cnt_q[p] >= p_total_q[p]);
    end
  end
  a_enc_job_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enc_job_valid_o && enc_job_ready_i |-> $onehot(
      sim_enc_hit
  ))
  else $error("idn_dma_prog: encode job for no program entry or for two");
  a_reenc_jobs_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sim_enc_over == '0)
  else $error("idn_dma_prog: more encode jobs than selected sectors for a re-encode");
  a_reenc_jobs_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_ret && p_fetch_q[ret_idx].reenc |-> (sim_enc_cnt_q[ret_idx] == p_total_q[ret_idx]))
  else $error("idn_dma_prog: re-encode ready without one encode job per selected sector");
  a_discard_reenc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_i && fetch_i.discard |-> fetch_i.reenc)
  else $error("idn_dma_prog: discard fetch without reenc");
  a_reenc_not_raw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_i && fetch_i.reenc |-> !fetch_i.raw)
  else $error("idn_dma_prog: raw re-encode fetch");
`endif

endmodule

// idn_dma_prog_ent: program entry table of the DMA's program path.
// Function: each accepted idn_prog_fetch_t takes a free entry (lowest first; fetch_fire_o,
//   alloc_o) and keeps the fetch, its sector count, the sectors issued and done (encode
//   dones matched by tag plus the issuer's sector dones), the issue end, the error flag
//   (abort, AXI read error, poisoned parity context, copyback discard or stopped tag), the
//   XOR control loaded with the scatter list, and whether its error event is XOR_POISON.
//   An entry retires once nothing is outstanding: without error it is picked for
//   IDN_DEV_PROG_READY; in error it is offered to the chain free (ret_err_o, once the XOR
//   stream 0 no longer holds it) and ends with IDN_DEV_DRAINED. One event register: AXI
//   error (or XOR_POISON) events first, then DRAINED, then PROG_READY. A release of a tag
//   is held while an entry or the pending event is of that tag.
// Latency: the event register loads the cycle after its cause; prog_ready pulses in the
//   cycle the PROG_READY or DRAINED event becomes valid. fetch_ready_o is combinational.
// Handshakes: fetch and ev valid/ready, encode dones always taken; prog_ready is a pulse;
//   drained_o acknowledges the chain free's done as the DRAINED event is loaded.
module idn_dma_prog_ent #(
    parameter  int unsigned NPROG = 4,
    localparam int unsigned PW    = $clog2(NPROG),
    localparam int unsigned CNT_W = idn_pkg::IDN_SECT_W + 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Program fetches from the scheduler, stop state of fetch_i.tag, entry taken
    input  idn_pkg::idn_prog_fetch_t                        fetch_i,
    input  logic                                            fetch_valid_i,
    output logic                                            fetch_ready_o,
    input  logic                                            fetch_stop_i,
    output logic                                            fetch_fire_o,
    output logic                     [   PW-1:0]            alloc_o,
    // Release hold of rel_tag_i, abort by tag
    input  idn_pkg::idn_tag_t                               rel_tag_i,
    output logic                                            rel_hold_o,
    input  logic                                            abort_valid_i,
    input  idn_pkg::idn_tag_t                               abort_tag_i,
    // Entry state to the issuer, sector entries, chain free and XOR stream 0
    output idn_pkg::idn_prog_fetch_t [NPROG-1:0]            p_fetch_o,
    output logic                     [NPROG-1:0]            p_err_o,
    output logic                     [NPROG-1:0][CNT_W-1:0] p_total_o,
    output idn_pkg::idn_slot_t       [NPROG-1:0]            p_head_o,
    output logic                     [NPROG-1:0]            p_xacc_o,
    output idn_pkg::idn_xor_ctl_t    [NPROG-1:0]            p_xctl_o,
    // Issuer: current entry, sector start, issue end, scatter list (XOR control) loaded,
    // poisoned context read of the current entry
    input  logic                     [   PW-1:0]            cur_i,
    input  logic                                            sect_start_i,
    input  logic                                            sect_stop_i,
    input  logic                                            sgl_load_i,
    input  idn_pkg::idn_xor_ctl_t                           xctl_i,
    input  logic                                            pois_set_i,
    // Sector entries: sectors done per entry, error beat and its entry
    input  logic                     [NPROG-1:0]            sec_done_i,
    input  logic                                            beat_err_i,
    input  logic                     [   PW-1:0]            beat_err_prog_i,
    // Codec: encode dones (matched by tag); tags of accepted encode jobs, for the re-encode checks
    input  idn_pkg::idn_enc_done_t                          enc_done_i,
    input  logic                                            enc_done_valid_i,
    output logic                                            enc_done_ready_o,
    input  idn_pkg::idn_tag_t                               enc_job_tag_i,
    input  logic                                            enc_job_valid_i,
    input  logic                                            enc_job_ready_i,
    // Chain free: entries to free, its done with the entry, acknowledge (DRAINED taken)
    output logic                     [NPROG-1:0]            ret_err_o,
    input  logic                                            walk_done_i,
    input  logic                     [   PW-1:0]            walk_prog_i,
    output logic                                            drained_o,
    // XOR stream 0: entries in error that retire, entries it still holds
    output logic                     [NPROG-1:0]            x_end_req_o,
    input  logic                     [NPROG-1:0]            x_hold_i,
    // Program ready pulse to the scheduler, events to the recovery engine
    output idn_pkg::idn_tag_t                               prog_ready_tag_o,
    output logic                                            prog_ready_valid_o,
    output logic                                            prog_ready_err_o,
    output idn_pkg::idn_dma_ev_t                            ev_o,
    output logic                                            ev_valid_o,
    input  logic                                            ev_ready_i
);

  import idn_pkg::*;

  typedef logic [PW-1:0] pidx_t;
  typedef logic [CNT_W-1:0] cnt_t;

  if (NPROG < 2) begin : g_entries_check
    $fatal(1, "idn_dma_prog_ent: at least two entries");
  end

  // Only the tag of an encode done is used (programs are matched by tag).
  idn_enc_done_t unused_enc_done;
  assign unused_enc_done = enc_done_i;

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
      p_head_o[p] = p_fetch_q[p].head_slot;
    end
  end

  // XOR control per entry and the entry whose error event is IDN_DEV_XOR_POISON
  idn_xor_ctl_t [NPROG-1:0] p_xctl_q;
  logic         [NPROG-1:0] p_xacc_q;
  logic         [NPROG-1:0] p_xpe_q;  // the error event of the entry is IDN_DEV_XOR_POISON
  logic                     xf_pois_first;

  // A poisoned context read of an entry not yet in error puts it in error with its event.
  assign xf_pois_first = pois_set_i && !p_err_q[cur_i];

  // XOR control per entry, loaded with the scatter list (before any sector is issued).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_xacc_q <= '0;
      p_xpe_q  <= '0;
    end else begin
      if (fetch_fire) begin
        p_xacc_q[p_alloc] <= 1'b0;
        p_xpe_q[p_alloc]  <= 1'b0;
      end
      if (sgl_load_i) begin
        p_xacc_q[cur_i] <= (xctl_i.xop == IDN_XOP_ACC);
      end
      if (xf_pois_first) begin
        p_xpe_q[cur_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sgl_load_i) begin
      p_xctl_q[cur_i] <= xctl_i;
    end
  end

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
  logic                    ev_drn;
  logic                    ev_ret;
  logic                    beat_err_first;

  // The first error beat of a program not yet in error queues its AXI error event.
  assign beat_err_first = beat_err_i && !p_err_q[beat_err_prog_i];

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
  assign ret_err_o = p_retire & p_err_q & ~x_hold_i;
  assign x_end_req_o = p_retire & p_err_q;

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
  assign ev_drn  = ev_free && axi_none && walk_done_i;
  assign ev_ret  = ev_free && axi_none && !walk_done_i && !ret_none;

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
      ev_q.ev   <= p_xpe_q[axi_idx] ? IDN_DEV_XOR_POISON : IDN_DEV_AXI_ERR;
      ev_q.tag  <= p_fetch_q[axi_idx].tag;
      ev_q.sect <= '0;
    end else if (ev_drn) begin
      ev_q.ev   <= IDN_DEV_DRAINED;
      ev_q.tag  <= p_fetch_q[walk_prog_i].tag;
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
      pr_tag_q <= p_fetch_q[walk_prog_i].tag;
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
          if (sect_stop_i && (cur_i == pidx_t'(p))) begin
            p_issue_end_q[p] <= 1'b1;
          end
          if (abort_hit[p] || (beat_err_first && (beat_err_prog_i == pidx_t'(p)))) begin
            p_err_q[p] <= 1'b1;
          end
          if (beat_err_first && (beat_err_prog_i == pidx_t'(p))) begin
            p_axi_pend_q[p] <= 1'b1;
          end else if (ev_axi && (axi_idx == pidx_t'(p))) begin
            p_axi_pend_q[p] <= 1'b0;
          end
          // A parity program's poisoned context read: in error, with its event.
          if (xf_pois_first && (cur_i == pidx_t'(p))) begin
            p_err_q[p]      <= 1'b1;
            p_axi_pend_q[p] <= 1'b1;
          end
          if ((ev_drn && (walk_prog_i == pidx_t'(p))) || (ev_ret && (ret_idx == pidx_t'(p)))) begin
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
    if (sect_start_i) begin
      p_issued_q[cur_i] <= p_issued_q[cur_i] + cnt_t'(1);
    end
    for (int p = 0; p < NPROG; p++) begin
      if (enc_done_hit[p] || sec_done_i[p]) begin
        p_done_q[p] <= p_done_q[p] + cnt_t'(enc_done_hit[p]) + cnt_t'(sec_done_i[p]);
      end
    end
  end

  assign fetch_fire_o = fetch_fire;
  assign alloc_o      = p_alloc;
  assign p_fetch_o    = p_fetch_q;
  assign p_err_o      = p_err_q;
  assign p_total_o    = p_total_q;
  assign p_xacc_o     = p_xacc_q;
  assign p_xctl_o     = p_xctl_q;
  assign drained_o    = ev_drn;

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
  else $error("idn_dma_prog_ent: program fetch dropped or changed while waiting");
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o
  ))
  else $error("idn_dma_prog_ent: event not held");
  a_enc_done_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_done_valid_i |-> $onehot(
      enc_done_hit
  ))
  else $error("idn_dma_prog_ent: encode done for no program entry");
  a_done_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (enc_done_hit | sec_done_i) != '0 |-> (p_busy_q & (enc_done_hit | sec_done_i)) != '0)
  else $error("idn_dma_prog_ent: sector done for an idle program entry");
  a_fetch_tag_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_fire |-> !(|(p_busy_q & fetch_tag_hit)))
  else $error("idn_dma_prog_ent: program fetch for a tag already fetching");
  a_pr_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ev_ret && ev_drn))
  else $error("idn_dma_prog_ent: two program ready pulses at once");

  // Re-encode: encode jobs accepted per entry (matched by tag) never exceed its selected
  // sectors and equal them when it retires without error; a fetch with discard has reenc,
  // and a re-encode is never raw.
  cnt_t [NPROG-1:0] sim_enc_cnt_q;
  logic [NPROG-1:0] sim_enc_hit;
  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      sim_enc_hit[p] = enc_job_valid_i && enc_job_ready_i && p_busy_q[p]
                       && (p_fetch_q[p].tag == enc_job_tag_i);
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
    enc_job_valid_i && enc_job_ready_i |-> $onehot(
      sim_enc_hit
  ))
  else $error("idn_dma_prog_ent: encode job for no program entry or for two");
  a_reenc_jobs_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sim_enc_over == '0)
  else $error("idn_dma_prog_ent: more encode jobs than selected sectors for a re-encode");
  a_reenc_jobs_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_ret && p_fetch_q[ret_idx].reenc |-> (sim_enc_cnt_q[ret_idx] == p_total_q[ret_idx]))
  else $error("idn_dma_prog_ent: re-encode ready without one encode job per selected sector");
  a_discard_reenc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_i && fetch_i.discard |-> fetch_i.reenc)
  else $error("idn_dma_prog_ent: discard fetch without reenc");
  a_reenc_not_raw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_i && fetch_i.reenc |-> !fetch_i.raw)
  else $error("idn_dma_prog_ent: raw re-encode fetch");
`endif

endmodule

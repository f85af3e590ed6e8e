// idn_sched_die: per-die engine of the die scheduler.
// Function: the die's entries, block CAM and their updates (idn_sched_ent), the entry
//   classification, reservation choice and candidate selection (idn_sched_sel), the die
//   state: active operation, suspend, cache follower, channel reset (idn_sched_dst), and
//   the retry sequence (idn_sched_retry). It registers the take pulses of the shared logic
//   (they act one cycle later) and its offers: one read or retry reservation, one candidate
//   operation and one copyback fetch at a time; it returns queue credits, offers CUT events
//   and chain releases. A copyback is two entries of one tag: a read entry on the source
//   die and a program entry on the destination die, which waits in CB_WAIT for the
//   recovery engine's outcome (cb_i) and then offers its re-encode or discard fetch.
// Latency: a command presented in cycle n is inserted in n+1 and visible to reservation and
//   dispatch in n+2; a take (reservation, program, candidate, copyback fetch) in n acts on
//   the entries in n+1 (no offer of its kind in n+1); an offer chosen in n is offered in n+1.
// Handshakes: res_valid_o/cand_valid_o/cbf_valid_o are requests taken by one-cycle take
//   pulses in the cycle they are granted; issued_i marks the channel accepting the operation
//   taken last; cut_valid_o/cut_ready_i and rel_valid_o/rel_ready_i requests taken in the
//   cycle they are granted (they may change while not taken); credit_o one pulse per freed
//   queue entry; rt_valid_i/rt_ready_o valid/ready.
module idn_sched_die
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    // Liveness check: cycles an entry may wait to be issued while its channel is not in reset
    parameter int unsigned LIVE_BOUND = 1000000,
    // Cycles a copyback's program entry may wait in CB_WAIT while its source channel is not
    // in reset (0: not checked)
    parameter int unsigned CB_BOUND = 0,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input idn_ctl_t ctl_i,
    // Command insert (commands of this die, registered here, inserted in the next cycle) and
    // queue credits
    input logic ins_valid_i,
    input idn_cmd_t ins_cmd_i,
    input logic ins_cb_i,  // an entry of a copyback (kind COPYBACK: its read entry)
    input logic ins_cbp_i,  // ... its program entry (kind program)
    input logic ins_ab_i,  // its tag was aborted since its acceptance, this cycle included
    input logic [EW-1:0] ins_sent_i,  // a copyback program entry: its read entry's index
    input logic ins_cbsd_i,  // a copyback read entry whose program entry is on the same die
    output logic [EW-1:0] ins_idx_o,  // entry the registered command takes this cycle
    output logic credit_o,
    // Program reservations: the die's queued programs, its oldest, their take and done pulses
    output idn_tag_t [N_ENT-1:0] ent_tag_o,
    output logic [N_ENT-1:0][IDN_SECT_W:0] ent_cnt_o,  // selected sectors
    output logic [N_ENT-1:0] ent_prog_q_o,  // queued program without slots
    output logic [N_ENT-1:0] ent_prog_ok_o,  // ... allowed to reserve now
    output logic [N_ENT-1:0] ent_prog_ab_o,  // ... aborted: cut when taken
    output logic [N_ENT-1:0] ent_prog_old_o,  // the program the die offers (one-hot)
    output logic [N_ENT-1:0] ent_prog_pend_o,  // program holding slots, data not yet in
    output logic prog_act_o,  // a program or erase holds slots or runs on the die
    output logic [N_ENT-1:0] ent_rd_hold_o,  // read holding slots, data not yet out
    // Copyback: read entries allowed to be reserved with their program, whether the program
    // offered is a copyback, the program order's oldest member's read entry (die, index) and
    // whether it is a copyback program entry, whose wait for its read entry comes back
    // registered, and the pulses of the copyback's turn acting on its read entry (cut:
    // aborted at its turn, acts next cycle; done: its chain, with res_head_i)
    output logic [N_ENT-1:0] ent_cbr_ok_o,
    output logic prog_old_cb_o,
    output logic prog_head_cb_o,
    input logic cb_wait_i,
    output logic [IDN_DIE_W-1:0] prog_old_sdie_o,
    output logic [EW-1:0] prog_old_sent_o,
    input logic cbr_cut_i,
    input logic [EW-1:0] cbr_cut_ent_i,
    input logic cbr_done_i,
    input logic [EW-1:0] cbr_done_ent_i,
    input logic prog_take_i,
    input logic [EW-1:0] prog_take_ent_i,
    input logic prog_done_i,
    input logic [EW-1:0] prog_done_ent_i,
    // Read and retry reservations
    output logic res_valid_o,
    output logic res_rt_o,  // the request is the retry sequence's
    output logic [IDN_SECT_W:0] res_cnt_o,
    input logic res_defer_i,  // held back by the channel share: not waited for
    input logic res_take_i,
    input logic res_done_i,
    input idn_slot_t res_head_i,  // with res_done_i and prog_done_i
    // Program data in the buffer (DMA pulse, all dies)
    input logic prog_ready_valid_i,
    input idn_tag_t prog_ready_tag_i,
    input logic prog_ready_err_i,  // fetch failed or aborted: slots already freed
    // Copyback outcome from the recovery engine (all dies), and the die's pending copyback
    // fetch (taken by a pulse in its valid cycle)
    input logic cb_valid_i,
    input idn_cb_done_t cb_i,
    output logic cb_hit_o,  // the outcome found a program entry of the die in CB_WAIT
    output logic cbf_valid_o,
    output sch_cbf_t cbf_o,  // the fetch taken in the previous cycle
    input logic cbf_take_i,
    // Channels in reset (levels; for the copyback wait check of the assertions)
    input logic [CFG.NUM_CH-1:0] ch_rst_i,
    // Candidate operation to the channel arbiter
    output logic cand_valid_o,
    output logic cand_read_o,
    output sch_cand_t cand_o,
    input logic cand_take_i,
    input logic issued_i,
    input logic cancel_i,  // the build of the candidate taken last was dropped
    // Channel events of this die, and channel-wide reset events
    input logic ev_valid_i,
    input idn_op_ev_t ev_i,
    input logic chan_tmo_i,
    input logic chan_rst_done_i,
    // Retry requests of this die
    input logic rt_valid_i,
    output logic rt_ready_o,
    input sch_rt_t rt_i,
    // Abort by tag (all dies)
    input logic abort_valid_i,
    input idn_tag_t abort_tag_i,
    // CUT events
    output logic cut_valid_o,
    input logic cut_ready_i,
    output sch_cut_t cut_o,
    // Chain release: the slots of a read that timed out before its data came out
    output logic rel_valid_o,
    input logic rel_ready_i,
    output idn_res_rel_t rel_o,
    // Status
    output logic idle_o
);

  localparam int unsigned INFL_W = $clog2(N_ENT + 1);

  if (N_ENT > (1 << EW)) begin : g_check_ent
    $fatal(1, "idn_sched_die: DIE_Q_DEPTH + SCH_INFL exceeds the entry index width");
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  sch_cand_t pres_c_q;
  logic [EW-1:0] res_e0_q, res_e1_q;
  logic res_pair_q;
  // Takes in flight: a take pulse of cycle n is registered and acts on the entries and the
  // die state in n+1. The taker records its choice in n (the builder its candidate, the
  // reservation unit its count), so the die records it in n as well (pres_c_q, res_e0_q,
  // res_e1_q, res_pair_q, res_tk_rt_q, pt_ent_q, pt_drop_q) and acts on that record, not on
  // its choice of n+1. In n+1 the die offers nothing of the kind taken (dst_v), and an
  // abort of an entry that may have been taken in n is applied in n+1 (see the abort rule).
  logic cand_tk_q, res_tk_q, res_tk_rt_q, pt_q, pt_drop_q;
  logic [EW-1:0] pt_ent_q;
  // The channel share's hold-back of the die's read reservation, registered: it depends on
  // the reservation unit and the share, and only decides whether a ready read waits
  // (bounded) to carry cache, so the candidate does not depend on it in the same cycle.
  logic res_defer_q;
  // The read or retry reservation offer, registered: chosen by the selection in n from the
  // entries and die state of n, offered to the share and the reservation unit in n+1, so
  // their choice across the dies starts from registers. The offer is dropped when it is
  // taken, when an abort names its read, and on a channel timeout or reset done; otherwise
  // nothing of n changes it (see the offer register below).
  logic off_v_q, off_rt_q, off_has_p_q;
  logic [EW-1:0] off_r_q, off_p_q;
  logic [IDN_SECT_W:0] off_cnt_q;
  // The candidate offer, registered likewise: the builder's choice across the dies starts
  // from registers. Dropped when taken and whenever anything of n may change it (see the
  // candidate register below).
  logic cof_v_q, cof_read_q;
  sch_cand_t cof_q;
  logic cand_want, cand_want_read;
  sch_cand_t cand_sel;

  // ---------------------------------------------------------------------------------------
  // Entry array with its block CAM and order matrices; classification and selection
  // ---------------------------------------------------------------------------------------
  sch_ent_t [N_ENT-1:0] ent_q;
  logic [N_ENT-1:0][N_ENT-1:0] dep_q, reach_q, before_q, mrg_q;
  logic [N_ENT-1:0] v_vec, rd_vec, pe_vec, ev_match, ab_hit;
  logic suspv, quiet, mw_inc;
  logic pe_rdy;  // an operation that is no read is ready and fits (the overtaking count)
  logic ot_rdy, pg_ovt;  // an erase or die-wide operation (or a read) a program overtakes
  logic [INFL_W-1:0] infl;
  logic rt_act;  // retry sequence active: the die is exclusive
  logic rt_wait;  // ... its request taken, waiting for the die
  logic rt_cand_valid, rt_res_want, rt_rel_valid;
  idn_res_rel_t rt_rel;
  sch_cand_t rt_cand;
  logic [IDN_SECT_W:0] rt_cnt;
  logic [EW-1:0] res_r, res_p;
  logic res_has_p, res_rt_want, res_want;
  logic [IDN_SECT_W:0] res_cnt;
  sch_dst_t dst;
  sch_dst_t dst_v;  // die state as the selection sees it: a take in flight counts as done
  logic quiet_sel;
  logic opt_susp, opt_cache_rd, opt_cache_pg;
  logic cbf_want;
  logic [EW-1:0] cbf_idx;

  assign opt_susp = ctl_i.susp_en && ctl_i.opt[IDN_OPT_SUSPEND].en && ctl_i.opt[IDN_OPT_RESUME].en;
  assign opt_cache_rd = ctl_i.opt[IDN_OPT_CACHE_SEQ].en && ctl_i.opt[IDN_OPT_CACHE_END].en;
  assign opt_cache_pg = ctl_i.opt[IDN_OPT_CACHE_PROG].en;

  logic ev_act;
  logic pres_norm;  // the operation taken last is of queue entries
  logic res_rd_take;  // a read reservation taken last cycle acts now
  logic res_rd_done;  // ... and its chain arrives
  logic cand_tk;  // the candidate taken last cycle acts now (not cancelled)
  // The copyback cut of the read entry, registered like the program take it comes with.
  logic cbr_cut_q;
  logic [EW-1:0] cbr_cut_ent_q;
  logic cbf_tk_q;
  logic [EW-1:0] cbf_tk_ent_q;

  assign pres_norm   = pres_c_q.ck == CK_NORMAL;
  assign res_rd_take = res_tk_q && !res_tk_rt_q;
  assign res_rd_done = res_done_i && !dst.res_rt;
  // A channel timeout in the cycle after the take cancels the build: the take never acts.
  assign cand_tk     = cand_tk_q && !cancel_i;

  idn_sched_ent #(
      .CFG       (CFG),
      .LIVE_BOUND(LIVE_BOUND),
      .CB_BOUND  (CB_BOUND)
  ) u_ent (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ins_valid_i       (ins_valid_i),
      .ins_cmd_i         (ins_cmd_i),
      .ins_cb_i          (ins_cb_i),
      .ins_cbp_i         (ins_cbp_i),
      .ins_ab_i          (ins_ab_i),
      .ins_sent_i        (ins_sent_i),
      .ins_cbsd_i        (ins_cbsd_i),
      .ins_idx_o         (ins_idx_o),
      .ent_o             (ent_q),
      .v_vec_i           (v_vec),
      .rd_vec_i          (rd_vec),
      .pe_vec_i          (pe_vec),
      .dep_o             (dep_q),
      .reach_o           (reach_q),
      .before_o          (before_q),
      .mrg_o             (mrg_q),
      .ev_valid_i        (ev_valid_i),
      .ev_i              (ev_i),
      .chan_tmo_i        (chan_tmo_i),
      .chan_rst_done_i   (chan_rst_done_i),
      .dst_i             (dst),
      .ev_act_i          (ev_act),
      .ev_match_o        (ev_match),
      .pt_i              (pt_q),
      .pt_ent_i          (pt_ent_q),
      .pt_drop_i         (pt_drop_q),
      .res_rd_take_i     (res_rd_take),
      .res_e0_i          (res_e0_q),
      .res_e1_i          (res_e1_q),
      .res_pair_i        (res_pair_q),
      .cand_tk_i         (cand_tk),
      .pres_c_i          (pres_c_q),
      .issued_i          (issued_i),
      .cancel_i          (cancel_i),
      .cbr_cut_i         (cbr_cut_q),
      .cbr_cut_ent_i     (cbr_cut_ent_q),
      .cbf_tk_i          (cbf_tk_q),
      .cbf_tk_ent_i      (cbf_tk_ent_q),
      .res_rd_done_i     (res_rd_done),
      .prog_done_i       (prog_done_i),
      .prog_done_ent_i   (prog_done_ent_i),
      .cbr_done_i        (cbr_done_i),
      .cbr_done_ent_i    (cbr_done_ent_i),
      .res_head_i        (res_head_i),
      .prog_ready_valid_i(prog_ready_valid_i),
      .prog_ready_tag_i  (prog_ready_tag_i),
      .prog_ready_err_i  (prog_ready_err_i),
      .cb_valid_i        (cb_valid_i),
      .cb_i              (cb_i),
      .cb_hit_o          (cb_hit_o),
      .abort_valid_i     (abort_valid_i),
      .abort_tag_i       (abort_tag_i),
      .ab_hit_o          (ab_hit),
      .cut_valid_o       (cut_valid_o),
      .cut_ready_i       (cut_ready_i),
      .cut_o             (cut_o),
      .credit_o          (credit_o),
      .ch_rst_i          (ch_rst_i)
  );

  idn_sched_sel #(
      .CFG(CFG)
  ) u_sel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .opt_susp_i     (opt_susp),
      .opt_cache_rd_i (opt_cache_rd),
      .opt_cache_pg_i (opt_cache_pg),
      .susp_max_i     (ctl_i.susp_max),
      .susp_min_run_i (ctl_i.susp_min_run),
      .ent_i          (ent_q),
      .dep_i          (dep_q),
      .reach_i        (reach_q),
      .before_i       (before_q),
      .mrg_i          (mrg_q),
      .dst_i          (dst_v),
      .rt_act_i       (rt_act),
      .rt_wait_i      (rt_wait),
      .rt_cand_valid_i(rt_cand_valid),
      .rt_cand_i      (rt_cand),
      .rt_res_want_i  (rt_res_want),
      .rt_cnt_i       (rt_cnt),
      .res_defer_i    (res_defer_q),
      .cb_wait_i      (cb_wait_i),
      .v_vec_o        (v_vec),
      .rd_vec_o       (rd_vec),
      .pe_vec_o       (pe_vec),
      .suspv_o        (suspv),
      .quiet_o        (quiet_sel),
      .infl_o         (infl),
      .ent_tag_o      (ent_tag_o),
      .ent_cnt_o      (ent_cnt_o),
      .ent_prog_q_o   (ent_prog_q_o),
      .ent_prog_ok_o  (ent_prog_ok_o),
      .ent_prog_ab_o  (ent_prog_ab_o),
      .ent_prog_old_o (ent_prog_old_o),
      .ent_prog_pend_o(ent_prog_pend_o),
      .prog_act_o     (prog_act_o),
      .ent_rd_hold_o  (ent_rd_hold_o),
      .ent_cbr_ok_o   (ent_cbr_ok_o),
      .prog_old_cb_o  (prog_old_cb_o),
      .prog_head_cb_o (prog_head_cb_o),
      .prog_old_sdie_o(prog_old_sdie_o),
      .prog_old_sent_o(prog_old_sent_o),
      .cbf_want_o     (cbf_want),
      .cbf_idx_o      (cbf_idx),
      .res_valid_o    (res_want),
      .res_cnt_o      (res_cnt),
      .res_rt_want_o  (res_rt_want),
      .res_r_o        (res_r),
      .res_p_o        (res_p),
      .res_has_p_o    (res_has_p),
      .cand_valid_o   (cand_want),
      .cand_read_o    (cand_want_read),
      .cand_o         (cand_sel),
      .mw_inc_o       (mw_inc),
      .pe_rdy_o       (pe_rdy),
      .ot_rdy_o       (ot_rdy),
      .pg_ovt_o       (pg_ovt)
  );

  // A take in flight: the candidate is being built, the reservation is outstanding. The
  // retry sequence sees the die as not quiet while a read reservation is offered or in
  // flight (its read does not hold slots in the entry array yet): an offer of the register
  // may be taken in this cycle.
  always_comb begin
    dst_v      = dst;
    dst_v.pres = dst.pres || cand_tk_q;
    if (res_tk_q) begin
      dst_v.res_out = 1'b1;
      dst_v.res_rt  = res_tk_rt_q;
    end
  end

  assign quiet = quiet_sel && !res_tk_q && !off_v_q;

  // ---------------------------------------------------------------------------------------
  // Reservation offer register. The offer of cycle n is taken in n+1 at the earliest and
  // acts on the entries in n+2. It stays valid: its reads are queued and not aborted in n
  // (the selection offers no marked entry, and an abort in n drops the offer), and only
  // its own take moves a queued read on (a take in flight offers nothing, so no second
  // offer of the die is taken in between). An abort in the take cycle n+1 marks the read,
  // which the take then keeps running, as when abort and take fall into one cycle. A
  // channel timeout or reset done drops the offer; the selection offers no read in reset.
  // ---------------------------------------------------------------------------------------
  logic off_kill;

  assign off_kill = chan_tmo_i || chan_rst_done_i ||
                    (!res_rt_want && (ab_hit[res_r] || (res_has_p && ab_hit[res_p])));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_v_q  <= 1'b0;
      off_rt_q <= 1'b0;
    end else begin
      off_v_q  <= res_want && !res_take_i && !off_kill;
      off_rt_q <= res_rt_want;
    end
  end

  // The offered entries index the entry array, and the share compares the count with its
  // channel's room whether or not the die offers (its priority is a level): reset although
  // only used with off_v_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_r_q     <= '0;
      off_p_q     <= '0;
      off_has_p_q <= 1'b0;
      off_cnt_q   <= '0;
    end else if (res_want) begin
      off_r_q     <= res_r;
      off_p_q     <= res_p;
      off_has_p_q <= res_has_p;
      off_cnt_q   <= res_cnt;
    end
  end

  assign res_valid_o = off_v_q;
  assign res_rt_o    = off_rt_q;
  assign res_cnt_o   = off_cnt_q;

  // ---------------------------------------------------------------------------------------
  // Candidate offer register. The candidate of cycle n is taken in n+1 at the earliest and
  // acts on the entries and the die state in n+2. It is dropped when it is taken and in any
  // cycle with a pulse that changes the entries or the die state it was chosen from: an
  // event of the die, a channel timeout or reset done, a reservation response, the issue or
  // cancel of the build in flight, or an abort of one of the die's entries (a marked queued
  // entry is cut in the next cycle). Otherwise only takes move the entries it names (a take
  // in flight offers nothing), and inserts, reservation takes and program data only add
  // entries or make others ready, which a later offer uses.
  // ---------------------------------------------------------------------------------------
  logic cof_kill;

  assign cof_kill = cand_take_i || ev_valid_i || chan_tmo_i || chan_rst_done_i || res_done_i ||
                    issued_i || cancel_i || (ab_hit != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cof_v_q    <= 1'b0;
      cof_read_q <= 1'b0;
    end else begin
      cof_v_q    <= cand_want && !cof_kill;
      cof_read_q <= cand_want_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_want) begin
      cof_q <= cand_sel;
    end
  end

  assign cand_valid_o = cof_v_q;
  assign cand_read_o  = cof_read_q;
  assign cand_o       = cof_q;

  // ---------------------------------------------------------------------------------------
  // Copyback fetch offer register: the oldest program entry whose fetch is pending. Its
  // take is registered (cbf_tk_q) and clears the pending flag in the next cycle, in which
  // the die offers none (the flag is still set then). The entry stays in FETCH with its
  // fields unchanged until the DMA answers the fetch, so the offer stays valid.
  // ---------------------------------------------------------------------------------------
  logic cbo_v_q;
  logic [EW-1:0] cbo_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbo_v_q      <= 1'b0;
      cbo_idx_q    <= '0;
      cbf_tk_q     <= 1'b0;
      cbf_tk_ent_q <= '0;
    end else begin
      cbo_v_q  <= cbf_want && !cbf_take_i && !cbf_tk_q;
      cbf_tk_q <= cbf_take_i;
      if (cbf_want) begin
        cbo_idx_q <= cbf_idx;
      end
      if (cbf_take_i) begin
        cbf_tk_ent_q <= cbo_idx_q;
      end
    end
  end

  // The fields of the fetch taken in the previous cycle (the scheduler reads them in the
  // cycle after the take, from its registered grant): the entry is still in FETCH with its
  // pending flag set then, its fields unchanged.
  assign cbf_valid_o = cbo_v_q;
  assign cbf_o = '{
          tag: ent_q[cbf_tk_ent_q].tag,
          head: ent_q[cbf_tk_ent_q].head,
          block: ent_q[cbf_tk_ent_q].block,
          page: ent_q[cbf_tk_ent_q].page,
          t: ent_q[cbf_tk_ent_q].t,
          ok: ent_q[cbf_tk_ent_q].cbok
      };

  // ---------------------------------------------------------------------------------------
  // Die state
  // ---------------------------------------------------------------------------------------
  idn_sched_dst #(
      .CFG(CFG)
  ) u_dst (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ev_valid_i     (ev_valid_i),
      .ev_i           (ev_i),
      .chan_tmo_i     (chan_tmo_i),
      .chan_rst_done_i(chan_rst_done_i),
      .cand_take_i    (cand_tk),
      .issued_i       (issued_i),
      .cancel_i       (cancel_i && !cand_tk_q),
      .pres_ck_i      (pres_c_q.ck),
      .pres_kind_i    (pres_c_q.kind),
      .pres_cache_i   (pres_c_q.cache),
      .pres_tag_i     (pres_c_q.tag),
      .suspv_i        (suspv),
      .mw_inc_i       (mw_inc),
      .pe_rdy_i       (pe_rdy),
      .pg_ovt_i       (pg_ovt),
      .res_take_i     (res_tk_q),
      .res_rt_i       (res_tk_rt_q),
      .res_done_i     (res_done_i),
      .dst_o          (dst),
      .ev_act_o       (ev_act)
  );

  // ---------------------------------------------------------------------------------------
  // Retry sequence: set feature, re-read, hold the die until the next attempt or done
  // ---------------------------------------------------------------------------------------
  idn_sched_retry #(
      .CFG(CFG)
  ) u_retry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctl_i          (ctl_i),
      .rt_valid_i     (rt_valid_i),
      .rt_ready_o     (rt_ready_o),
      .rt_i           (rt_i),
      .quiet_i        (quiet),
      .in_reset_i     (dst.in_reset),
      .pres_i         (dst_v.pres),
      .ev_valid_i     (ev_valid_i),
      .ev_i           (ev_i),
      .chan_tmo_i     (chan_tmo_i),
      .chan_rst_done_i(chan_rst_done_i),
      .issued_i       (issued_i),
      .issued_ck_i    (pres_c_q.ck),
      .res_want_o     (rt_res_want),
      .res_cnt_o      (rt_cnt),
      .res_done_i     (res_done_i && dst.res_rt),
      .res_head_i     (res_head_i),
      .act_o          (rt_act),
      .wait_o         (rt_wait),
      .cand_valid_o   (rt_cand_valid),
      .cand_o         (rt_cand),
      .rel_valid_o    (rt_rel_valid),
      .rel_o          (rt_rel)
  );

  // ---------------------------------------------------------------------------------------
  // Chain release. A read times out in its busy phase, before its data output (DATA_DONE
  // not seen): no sector landed, so no client frees a slot of its chain. A merged read's
  // two entries share one chain. One timeout per die per channel reset, so one register is
  // enough (asserted).
  // ---------------------------------------------------------------------------------------
  logic         rel_set;
  idn_res_rel_t rel_new;
  logic         rel_v_q;
  idn_res_rel_t rel_q;

  always_comb begin
    rel_set = 1'b0;
    rel_new = '0;
    if (ev_valid_i && (ev_i.ev == IDN_EV_TIMEOUT) && (ev_i.kind == IDN_NOP_READ)) begin
      for (int i = 0; i < N_ENT; i++) begin
        // A copyback's chain is never released: its slots are program-class slots, freed by
        // the discard fetch that follows the recovery engine's outcome.
        if (ev_match[i] && rd_vec[i] && !ent_q[i].cb && (ent_q[i].st == ES_ISSUED) &&
            !ent_q[i].data_done) begin
          rel_set           = 1'b1;
          rel_new.head_slot = ent_q[i].head;
          rel_new.count     = rel_new.count + ent_q[i].cnt;
        end
      end
    end
    if (rt_rel_valid) begin
      rel_set = 1'b1;
      rel_new = rt_rel;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_v_q <= 1'b0;
    end else if (rel_set) begin
      rel_v_q <= 1'b1;
    end else if (rel_ready_i) begin
      rel_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_set) begin
      rel_q <= rel_new;
    end
  end

  assign rel_valid_o = rel_v_q;
  assign rel_o = rel_q;

  assign idle_o = (v_vec == '0) && !rt_act && !dst_v.pres && !dst_v.res_out && !pt_q && !off_v_q &&
                  !cof_v_q;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  // Take pulses, registered (see the state declarations).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_tk_q     <= 1'b0;
      res_tk_q      <= 1'b0;
      pt_q          <= 1'b0;
      cbr_cut_q     <= 1'b0;
      cbr_cut_ent_q <= '0;
    end else begin
      cand_tk_q <= cand_take_i;
      res_tk_q  <= res_take_i;
      pt_q      <= prog_take_i;
      cbr_cut_q <= cbr_cut_i;
      if (cbr_cut_i) begin
        cbr_cut_ent_q <= cbr_cut_ent_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_defer_q <= 1'b0;
    end else begin
      res_defer_q <= res_defer_i;
    end
  end

  // The program taken and whether it was aborted when taken (cut, nothing reserved): they
  // select an entry, so they are reset although only used with pt_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pt_ent_q    <= '0;
      pt_drop_q   <= 1'b0;
      res_tk_rt_q <= 1'b0;
    end else begin
      if (prog_take_i) begin
        pt_ent_q  <= prog_take_ent_i;
        pt_drop_q <= ent_q[prog_take_ent_i].abrt;
      end
      if (res_take_i) begin
        res_tk_rt_q <= off_rt_q;
      end
    end
  end

  // Entry payload and records: datapath registers with enables.
  always_ff @(posedge clk_i) begin
    if (cand_take_i) begin
      pres_c_q <= cand_o;
    end
  end

  // Entries of the outstanding read reservation: they index the entry array, so they are
  // reset although only used with res_done_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_e0_q   <= '0;
      res_e1_q   <= '0;
      res_pair_q <= 1'b0;
    end else if (res_take_i && !off_rt_q) begin
      res_e0_q   <= off_r_q;
      res_e1_q   <= off_p_q;
      res_pair_q <= off_has_p_q;
    end
  end
`ifndef SYNTHESIS
  // Reads overtaking a ready operation that is no read: while the die has no program or
  // erase active and no retry sequence, at most SCH_RD_OVT reads are issued while one is
  // ready, plus the read already offered or being built when the turn comes and the cache
  // follower owed then; the count clears when an operation that is no read is issued.
  int unsigned ovt_chk_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovt_chk_q <= 0;
    end else if (issued_i && pres_norm && (pres_c_q.kind != IDN_NOP_READ)) begin
      ovt_chk_q <= 0;
    end else if (issued_i && pres_norm && pe_rdy && !dst.act_v && !rt_act) begin
      ovt_chk_q <= ovt_chk_q + 1;
    end
  end
  a_ovt_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovt_chk_q <= SCH_RD_OVT + 2);
  // Programs overtaking a ready erase or die-wide operation: at most SCH_PG_OVT, plus the
  // program already offered or being built when the program turn comes and the cache
  // follower owed then; the count clears when an erase or die-wide operation is issued.
  int unsigned pgo_chk_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pgo_chk_q <= 0;
    end else if (issued_i && pres_norm && (pres_c_q.kind != IDN_NOP_READ) &&
                 (pres_c_q.kind != IDN_NOP_PROGRAM)) begin
      pgo_chk_q <= 0;
    end else if (!ot_rdy || dst.in_reset) begin
      pgo_chk_q <= 0;
    end else if (issued_i && pres_norm && (pres_c_q.kind == IDN_NOP_PROGRAM) && !rt_act) begin
      pgo_chk_q <= pgo_chk_q + 1;
    end
  end
  a_pgo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pgo_chk_q <= SCH_PG_OVT + 2);
  // The dispatch rule bounds the entries in flight.
  a_infl_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(infl) <= SCH_INFL);
  a_take_with_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_take_i |-> cand_valid_o);
  a_res_take_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_take_i |-> res_valid_o);
  a_prog_take_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_take_i |-> ent_prog_ok_o[prog_take_ent_i]);
  a_prog_take_dest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_take_i |-> (ent_q[prog_take_ent_i].st == ES_QUEUED) &&
                    (ent_q[prog_take_ent_i].kind == IDN_NOP_PROGRAM));
  a_prog_done_resv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_done_i |-> (ent_q[prog_done_ent_i].st == ES_RESV));
  // A take in flight: nothing of its kind is offered or taken again until it acts, and the
  // entry it names is still the one that was offered.
  a_cand_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_tk_q |-> !cand_valid_o && !cand_take_i);
  a_res_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_tk_q |-> !res_valid_o && !res_take_i);
  a_prog_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pt_q && prog_take_i |-> (prog_take_ent_i != pt_ent_q));
  a_cand_tk_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_tk && pres_norm |->
      (ent_q[pres_c_q.ent0].st inside {ES_READY, ES_QUEUED}) &&
      (ent_q[pres_c_q.ent1].st inside {ES_READY, ES_QUEUED}));
  a_res_tk_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_rd_take |-> (ent_q[res_e0_q].st == ES_QUEUED) &&
                    (!res_pair_q || (ent_q[res_e1_q].st == ES_QUEUED)));
  a_prog_tk_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pt_q |-> (ent_q[pt_ent_q].st == ES_QUEUED) && (ent_q[pt_ent_q].kind == IDN_NOP_PROGRAM));
  // A marked (aborted) queued entry other than a program is never offered.
  a_abrt_not_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && (cand_o.ck == CK_NORMAL) |-> !ent_q[cand_o.ent0].abrt ||
                                                   (ent_q[cand_o.ent0].st != ES_QUEUED));
  // The registered candidate is still valid when it may be taken: its entries are in the
  // state they were offered in (a read or program ready, any other kind queued), nothing of
  // the die is in flight and its channel is not in reset.
  a_cand_offer_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o |-> !dst_v.pres && !dst.in_reset &&
                     ((cand_o.ck != CK_NORMAL) ||
                      (((cand_o.kind == IDN_NOP_READ) || (cand_o.kind == IDN_NOP_PROGRAM)) ?
                         ((ent_q[cand_o.ent0].st == ES_READY) &&
                          (ent_q[cand_o.ent1].st == ES_READY)) :
                         (ent_q[cand_o.ent0].st == ES_QUEUED))));
  a_abrt_not_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_o && !off_rt_q |-> !ent_q[off_r_q].abrt && (!off_has_p_q || !ent_q[off_p_q].abrt));
  // The registered offer is still valid when it may be taken: its reads are queued (a retry
  // offer: the sequence still wants it), nothing of the die is in flight or outstanding,
  // and a read offer is never present in a channel reset (a retry offer may be, as before).
  a_offer_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_o |-> (off_rt_q ? rt_res_want :
                                ((ent_q[off_r_q].st == ES_QUEUED) &&
                                 (ent_q[off_r_q].kind == IDN_NOP_READ) &&
                                 (!off_has_p_q || (ent_q[off_p_q].st == ES_QUEUED)) &&
                                 !dst.in_reset)) &&
                    !res_tk_q && !dst.res_out);
  a_rel_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_set |-> !rel_v_q || rel_ready_i);
  a_rel_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_ready_i |-> rel_v_q);
  a_rel_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(
      rel_o
  ));
  a_cbf_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cbf_take_i |-> cbf_valid_o);
  a_cbf_offer_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cbf_valid_o |-> ent_q[cbo_idx_q].cbf && (ent_q[cbo_idx_q].st == ES_FETCH) && !cbf_tk_q);
`endif

endmodule

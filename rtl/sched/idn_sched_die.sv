// idn_sched_die: per-die engine of the die scheduler.
// Function: holds the die's queue (DIE_Q_DEPTH queued plus SCH_INFL in-flight entries in one
//   array), its block-address CAM (a new command is compared with every entry of the die in
//   its arrival cycle and records the older entries to the same block and plane, or all of
//   them for a die-wide command, as dependencies; an entry is eligible when they are gone),
//   the age matrix, the two-plane merge matrix, the die state (idle, busy, suspending,
//   suspended, resuming, retry-exclusive, channel reset); the retry sequence is in
//   idn_sched_retry. It offers one read reservation and one candidate operation at a time to
//   the shared logic.
// Latency: a command inserted in cycle n is visible to reservation and dispatch in n+1.
// Handshakes: res_valid_o/cand_valid_o are requests taken by one-cycle take pulses (the
//   taker takes them in the cycle it grants them); issued_i marks the channel accepting the
//   operation taken last; cut_valid_o/cut_ready_i a request taken in the cycle it is
//   granted (it may change while not taken); credit_o one pulse per freed queue entry;
//   rt_valid_i/rt_ready_o valid/ready.
module idn_sched_die
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input idn_ctl_t ctl_i,
    // Command insert (commands of this die) and queue credits
    input logic ins_valid_i,
    input idn_cmd_t ins_cmd_i,
    output logic [EW-1:0] ins_idx_o,  // entry a command would take
    output logic credit_o,
    // Program reservations, in command order (shared logic walks its order FIFO)
    output idn_tag_t [N_ENT-1:0] ent_tag_o,
    output logic [N_ENT-1:0][IDN_SECT_W:0] ent_cnt_o,  // selected sectors
    output logic [N_ENT-1:0] ent_prog_q_o,  // queued program without slots
    output logic [N_ENT-1:0] ent_prog_ok_o,  // ... allowed to reserve now
    input logic prog_take_i,
    input logic [EW-1:0] prog_take_ent_i,
    input logic prog_done_i,
    input logic [EW-1:0] prog_done_ent_i,
    // Read and retry reservations
    output logic res_valid_o,
    output logic [IDN_SECT_W:0] res_cnt_o,
    input logic res_take_i,
    input logic res_done_i,
    input idn_slot_t res_head_i,  // with res_done_i and prog_done_i
    // Program data in the buffer (DMA pulse, all dies)
    input logic prog_ready_valid_i,
    input idn_tag_t prog_ready_tag_i,
    input logic prog_ready_err_i,  // fetch failed or aborted: slots already freed
    // Candidate operation to the channel arbiter
    output logic cand_valid_o,
    output logic cand_read_o,
    output sch_cand_t cand_o,
    input logic cand_take_i,
    input logic issued_i,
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
    // Status
    output logic idle_o
);

  localparam int unsigned CRED_W = $clog2(N_ENT + 1);
  localparam int unsigned INFL_W = $clog2(N_ENT + 1);

  if (N_ENT > (1 << EW)) begin : g_check_ent
    $error("idn_sched_die: DIE_Q_DEPTH + SCH_INFL exceeds the entry index width");
  end

  typedef enum logic [1:0] {
    SS_NONE       = 2'd0,
    SS_SUSPENDING = 2'd1,
    SS_SUSPENDED  = 2'd2,
    SS_RESUMING   = 2'd3
  } susp_e;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  sch_ent_t [N_ENT-1:0] ent_q, ent_d;
  logic [N_ENT-1:0][N_ENT-1:0] dep_q, dep_d;  // dep[i][j]: i waits for j
  logic [N_ENT-1:0][N_ENT-1:0] older_q, older_d;  // older[i][j]: i arrived before j
  logic [N_ENT-1:0][N_ENT-1:0] mrg_q, mrg_d;  // i and j form a two-plane pair

  logic in_reset_q, in_reset_d;
  logic cache_pend_q, cache_pend_d;
  logic cache_rd_q, cache_rd_d;  // follower kind: read (else prog)
  susp_e susp_q, susp_d;
  logic act_v_q, act_v_d;  // program or erase on the die
  logic act_ok_q, act_ok_d;  // ... that may be suspended
  idn_tag_t [1:0] act_tag_q, act_tag_d;
  logic [IDN_SUSP_RUN_W-1:0] run_q, run_d;
  logic [3:0] nsusp_q, nsusp_d;
  logic [SCH_SRD_W-1:0] srd_q, srd_d;
  logic [SCH_MWAIT_W-1:0] mw_q, mw_d;
  logic pres_q, pres_d;
  sch_cand_t pres_c_q;
  logic res_out_q, res_out_d;
  logic res_rt_q, res_rt_d;
  logic [EW-1:0] res_e0_q, res_e1_q;
  logic res_pair_q;
  logic [CRED_W-1:0] owed_q, owed_d;

  // ---------------------------------------------------------------------------------------
  // Entry classification
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] v_vec, rd_vec, pg_vec, pe_vec, elig, credited_vec;
  logic [N_ENT-1:0] issued_vec, susp_vec, rd_ready, pg_ready, ot_ready, rd_queued, rd_live;
  logic [N_ENT-1:0] rd_resv_any, pg_wait_vec;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      v_vec[i] = ent_q[i].st != ES_FREE;
      rd_vec[i] = ent_q[i].kind == IDN_NOP_READ;
      pg_vec[i] = ent_q[i].kind == IDN_NOP_PROGRAM;
      pe_vec[i] = sch_is_destructive(ent_q[i].kind);
      elig[i] = v_vec[i] && (dep_q[i] == '0);
      credited_vec[i] = v_vec[i] && ent_q[i].credited;
      issued_vec[i] = ent_q[i].st == ES_ISSUED;
      susp_vec[i] = ent_q[i].st == ES_SUSP;
      rd_ready[i] = rd_vec[i] && (ent_q[i].st == ES_READY);
      pg_ready[i] = pg_vec[i] && (ent_q[i].st == ES_READY) && elig[i];
      ot_ready[i] = !rd_vec[i] && !pg_vec[i] && (ent_q[i].st == ES_QUEUED) && elig[i];
      rd_queued[i] = rd_vec[i] && (ent_q[i].st == ES_QUEUED) && elig[i];
      rd_resv_any[i] = rd_vec[i] && ((ent_q[i].st == ES_RESV) || (ent_q[i].st == ES_READY));
      rd_live[i] = rd_queued[i] || rd_resv_any[i];
      pg_wait_vec[i]  = pg_vec[i] && ((ent_q[i].st == ES_QUEUED) || (ent_q[i].st == ES_RESV) ||
                                      (ent_q[i].st == ES_FETCH));
    end
  end

  // Oldest member of a set: no other member arrived before it.
  function automatic logic [N_ENT-1:0] oldest(logic [N_ENT-1:0] s,
                                              logic [N_ENT-1:0][N_ENT-1:0] old);
    logic [N_ENT-1:0] r;
    for (int i = 0; i < N_ENT; i++) begin
      logic earlier;
      earlier = 1'b0;
      for (int j = 0; j < N_ENT; j++) begin
        earlier |= s[j] && old[j][i];
      end
      r[i] = s[i] && !earlier;
    end
    return r;
  endfunction

  function automatic logic [EW-1:0] idx_of(logic [N_ENT-1:0] onehot);
    logic [EW-1:0] r;
    r = '0;
    for (int i = 0; i < N_ENT; i++) begin
      r |= onehot[i] ? EW'(i) : '0;
    end
    return r;
  endfunction

  logic busy, suspv, quiet;
  logic rt_act;  // retry sequence active: the die is exclusive
  logic rt_cand_valid;
  sch_cand_t rt_cand;
  logic [INFL_W-1:0] infl;
  assign busy  = |issued_vec;
  assign suspv = |susp_vec;
  assign quiet = !busy && !suspv && !cache_pend_q && !pres_q;

  always_comb begin
    infl = '0;
    for (int i = 0; i < N_ENT; i++) begin
      infl += INFL_W'(credited_vec[i]);
    end
  end

  logic opt_susp, opt_cache_rd, opt_cache_pg;
  assign opt_susp = ctl_i.susp_en && ctl_i.opt[IDN_OPT_SUSPEND].en && ctl_i.opt[IDN_OPT_RESUME].en;
  assign opt_cache_rd = ctl_i.opt[IDN_OPT_CACHE_SEQ].en && ctl_i.opt[IDN_OPT_CACHE_END].en;
  assign opt_cache_pg = ctl_i.opt[IDN_OPT_CACHE_PROG].en;

  // ---------------------------------------------------------------------------------------
  // CAM lookup of the incoming command and free entry
  // ---------------------------------------------------------------------------------------
  logic [EW-1:0] ins_idx;
  logic          ins_full;
  logic [N_ENT-1:0] ins_dep, ins_mrg;

  assign ins_idx_o = ins_idx;

  idn_lzc #(
      .WIDTH(N_ENT)
  ) u_free_idx (
      .in_i   (~v_vec),
      .cnt_o  (ins_idx),
      .empty_o(ins_full)
  );

  always_comb begin
    for (int j = 0; j < N_ENT; j++) begin
      logic same_blk, single;
      same_blk = (ent_q[j].block == ins_cmd_i.block);
      single = ($countones(ins_cmd_i.plane_mask) == 1) && ($countones(ent_q[j].plane_mask) == 1);
      ins_dep[j] = v_vec[j] &&
          (sch_is_barrier(ins_cmd_i.kind) || sch_is_barrier(ent_q[j].kind) ||
           (same_blk && ((ins_cmd_i.plane_mask & ent_q[j].plane_mask) != 2'b00)));
      ins_mrg[j] = v_vec[j] && (ent_q[j].kind == ins_cmd_i.kind) &&
                   ((ins_cmd_i.kind == IDN_NOP_READ) || (ins_cmd_i.kind == IDN_NOP_PROGRAM)) &&
                   same_blk && (ent_q[j].page == ins_cmd_i.page) &&
                   (ent_q[j].t == ins_cmd_i.t) && (ent_q[j].raw == ins_cmd_i.raw) && single &&
                   (ent_q[j].plane_mask != ins_cmd_i.plane_mask);
    end
  end

  logic [IDN_SECT_W:0] ins_cnt;
  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_ins_cnt (
      .in_i (ins_cmd_i.sect_mask),
      .cnt_o(ins_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Read reservation choice: the oldest eligible read (and its two-plane partner), one
  // reserved read ahead per die, and only when the die can run it soon (not behind a
  // program or erase that may not be suspended).
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] res_r_oh, res_q_oh;
  logic [EW-1:0] res_r, res_p;
  logic res_has_p, res_rd_want, res_rt_want, susp_left;
  logic [IDN_SECT_W:0] rt_cnt;
  logic rt_res_want;

  assign susp_left = opt_susp && (nsusp_q < ctl_i.susp_max);

  always_comb begin
    res_r_oh = oldest(rd_queued, older_q);
    res_r = idx_of(res_r_oh);
    res_q_oh = oldest(rd_queued & mrg_q[res_r], older_q);
    res_p = idx_of(res_q_oh);
    res_has_p = |res_q_oh;
    res_rt_want = rt_res_want && !res_out_q;
    // A retry sequence waits for a quiet die, and a die that owes the follower of a cache
    // read is not quiet until that read runs: its reservation must not wait for the sequence.
    res_rd_want = !in_reset_q && (!rt_act || (cache_pend_q && cache_rd_q)) && !res_out_q &&
                  (|rd_queued) && !(|rd_resv_any) &&
                  (!act_v_q || (act_ok_q && susp_left) || suspv);
    res_valid_o = res_rt_want || res_rd_want;
    res_cnt_o = res_rt_want ? rt_cnt : (ent_q[res_r].cnt + (res_has_p ? ent_q[res_p].cnt : '0));
  end

  // Programs may reserve unless they wait for a read that has no slots yet (that read needs
  // the reservation port, which a program waiting for quota would hold).
  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      logic [N_ENT-1:0] unres_rd;
      for (int j = 0; j < N_ENT; j++) begin
        unres_rd[j] = rd_vec[j] && (ent_q[j].st == ES_QUEUED);
      end
      ent_tag_o[i]     = ent_q[i].tag;
      ent_cnt_o[i]     = ent_q[i].cnt;
      ent_prog_q_o[i]  = pg_vec[i] && (ent_q[i].st == ES_QUEUED);
      ent_prog_ok_o[i] = ent_prog_q_o[i] && ((dep_q[i] & unres_rd) == '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Candidate operation
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] c_rd_oh, c_pg_oh, c_pgp_oh, c_ot_oh;
  logic [EW-1:0] c_rd, c_rd_p, c_pg, c_pg_p, c_ot;
  logic c_pg_wait, mw_expired, can_susp, rd_wait;
  logic rd_fits, pg_fits, rd_follow, pg_follow;

  always_comb begin
    c_rd_oh = oldest(rd_ready, older_q);
    c_rd = idx_of(c_rd_oh);
    c_rd_p = ent_q[c_rd].pair;
    c_pg_oh = oldest(pg_ready, older_q);
    c_pg = idx_of(c_pg_oh);
    c_pgp_oh = oldest(pg_ready & mrg_q[c_pg], older_q);
    c_pg_p = idx_of(c_pgp_oh);
    c_ot_oh = oldest(ot_ready, older_q);
    c_ot = idx_of(c_ot_oh);
    c_pg_wait = (c_pgp_oh == '0) && ((pg_wait_vec & mrg_q[c_pg]) != '0);
    mw_expired = &mw_q;
    rd_wait = res_rd_want || (res_out_q && !res_rt_q);
    rd_fits = 32'(infl) + (ent_q[c_rd].paired ? 2 : 1) <= SCH_INFL;
    pg_fits = 32'(infl) + ((c_pgp_oh != '0) ? 2 : 1) <= SCH_INFL;
    // A cache operation needs another operation of its kind to follow it.
    rd_follow = ((rd_live & ~c_rd_oh & ~(ent_q[c_rd].paired ? (N_ENT'(1) << c_rd_p) : '0)) != '0);
    pg_follow = ((pg_ready & ~c_pg_oh & ~c_pgp_oh) != '0);
    can_susp = opt_susp && act_v_q && act_ok_q && (susp_q == SS_NONE) &&
               (nsusp_q < ctl_i.susp_max) && (run_q >= ctl_i.susp_min_run) &&
               !cache_pend_q && !rt_act;
  end

  // Normal candidate from queue entries.
  function automatic sch_cand_t mk_cand(sch_ent_t a, idn_tag_t tb, idn_slot_t hb, logic [1:0] pmb,
                                        logic [EW-1:0] ia, logic [EW-1:0] ib, logic merged);
    sch_cand_t c;
    logic      a_first;
    a_first      = !merged || a.plane_mask[0];
    c            = '0;
    c.ck         = CK_NORMAL;
    c.kind       = a.kind;
    c.raw        = a.raw;
    c.plane_mask = merged ? (a.plane_mask | pmb) : a.plane_mask;
    c.block      = a.block;
    c.page       = a.page;
    c.t          = a.t;
    c.tag[0]     = a_first ? a.tag : tb;
    c.tag[1]     = !merged ? a.tag : (a_first ? tb : a.tag);
    c.head       = a_first ? a.head : hb;
    c.head1      = a_first ? hb : a.head;
    c.use_ram    = 1'b1;
    c.merged     = merged;
    c.ent0       = ia;
    c.ent1       = merged ? ib : ia;
    return c;
  endfunction

  function automatic sch_cand_t mk_susp_cand(sch_ck_e ck, idn_tag_t [1:0] tags);
    sch_cand_t c;
    c      = '0;
    c.ck   = ck;
    c.kind = (ck == CK_SUSPEND) ? IDN_NOP_SUSPEND : IDN_NOP_RESUME;
    c.tag  = tags;
    return c;
  endfunction

  logic mw_count;
  sch_cand_t rd_cand, pg_cand;
  assign rd_cand = mk_cand(
      ent_q[c_rd],
      ent_q[c_rd_p].tag,
      ent_q[c_rd_p].head,
      ent_q[c_rd_p].plane_mask,
      c_rd,
      c_rd_p,
      ent_q[c_rd].paired
  );
  assign pg_cand = mk_cand(
      ent_q[c_pg],
      ent_q[c_pg_p].tag,
      ent_q[c_pg_p].head,
      ent_q[c_pg_p].plane_mask,
      c_pg,
      c_pg_p,
      c_pgp_oh != '0
  );

  always_comb begin
    cand_valid_o = 1'b0;
    cand_o       = rd_cand;
    mw_count     = 1'b0;
    if (pres_q || in_reset_q) begin
      cand_valid_o = 1'b0;
    end else if (cache_pend_q) begin
      // The channel waits for the follower of a cache operation: offer only that kind.
      if (cache_rd_q && (rd_ready != '0) && rd_fits) begin
        cand_valid_o = 1'b1;
        cand_o       = rd_cand;
        cand_o.cache = opt_cache_rd && rd_follow && !rt_act;
      end else if (!cache_rd_q && (pg_ready != '0) && pg_fits) begin
        cand_valid_o = 1'b1;
        cand_o       = pg_cand;
        cand_o.cache = opt_cache_pg && pg_follow && !rt_act;
      end
    end else if (rt_act) begin
      if (rt_cand_valid) begin
        cand_valid_o = 1'b1;
        cand_o       = rt_cand;
      end else if (!busy && suspv && (susp_q == SS_SUSPENDED)) begin
        // Retry sequences wait for a quiet die: finish the suspended operation first.
        cand_valid_o = 1'b1;
        cand_o       = mk_susp_cand(CK_RESUME, act_tag_q);
      end
    end else if (busy) begin
      if (can_susp && (rd_ready != '0)) begin
        cand_valid_o = 1'b1;
        cand_o       = mk_susp_cand(CK_SUSPEND, act_tag_q);
      end
    end else if (suspv) begin
      if (susp_q == SS_SUSPENDED) begin
        if ((rd_ready != '0) && rd_fits && (32'(srd_q) < SCH_SUSP_READS)) begin
          cand_valid_o = 1'b1;
          cand_o       = rd_cand;
        end else if ((rd_resv_any == '0) || (32'(srd_q) >= SCH_SUSP_READS)) begin
          cand_valid_o = 1'b1;
          cand_o       = mk_susp_cand(CK_RESUME, act_tag_q);
        end
      end
    end else if ((rd_ready != '0) && rd_fits) begin
      cand_valid_o = 1'b1;
      cand_o       = rd_cand;
      cand_o.cache = opt_cache_rd && rd_follow;
    end else if (rd_wait && !mw_expired) begin
      // Reads first: hold programs and erases while the oldest read is being reserved.
      mw_count = 1'b1;
    end else if ((pg_ready != '0) && pg_fits && (!c_pg_wait || mw_expired)) begin
      cand_valid_o = 1'b1;
      cand_o       = pg_cand;
      cand_o.cache = opt_cache_pg && pg_follow;
    end else if ((pg_ready != '0) && c_pg_wait) begin
      mw_count = 1'b1;
    end else if (ot_ready != '0) begin
      cand_valid_o = 1'b1;
      cand_o = mk_cand(ent_q[c_ot], ent_q[c_ot].tag, ent_q[c_ot].head, ent_q[c_ot].plane_mask, c_ot,
                       c_ot, 1'b0);
    end
    cand_read_o = (cand_o.kind == IDN_NOP_READ);
  end

  // ---------------------------------------------------------------------------------------
  // CUT output: the first entry waiting to report its CUT
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] cut_vec;
  logic [   EW-1:0] cut_idx;
  logic             cut_none;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      cut_vec[i] = ent_q[i].st == ES_CUT;
    end
  end

  idn_lzc #(
      .WIDTH(N_ENT)
  ) u_cut_idx (
      .in_i   (cut_vec),
      .cnt_o  (cut_idx),
      .empty_o(cut_none)
  );

  assign cut_valid_o      = !cut_none;
  assign cut_o.tag        = ent_q[cut_idx].tag;
  assign cut_o.kind       = ent_q[cut_idx].kind;
  assign cut_o.plane_mask = ent_q[cut_idx].plane_mask;

  // ---------------------------------------------------------------------------------------
  // Entry updates, in order of precedence within a cycle
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] ev_match, freed, taken_now;
  logic              ev_act;
  logic [CRED_W-1:0] cred_add;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      ev_match[i] = v_vec[i] && ((ent_q[i].tag == ev_i.tag[0]) || (ent_q[i].tag == ev_i.tag[1]));
    end
    ev_act = act_v_q && (ev_i.tag[0] == act_tag_q[0]) && (ev_i.tag[1] == act_tag_q[1]);
  end

  always_comb begin
    ent_d    = ent_q;
    cred_add = '0;
    taken_now = '0;
    // Channel events.
    if (ev_valid_i) begin
      for (int i = 0; i < N_ENT; i++) begin
        if (ev_match[i] && ((ent_q[i].st == ES_ISSUED) || (ent_q[i].st == ES_SUSP))) begin
          case (ev_i.ev)
            IDN_EV_OP_DONE, IDN_EV_TIMEOUT: ent_d[i].st = ES_FREE;
            IDN_EV_DATA_DONE: ent_d[i].data_done = 1'b1;
            IDN_EV_SUSPENDED: begin
              if ((susp_q == SS_SUSPENDING) && ev_act) ent_d[i].st = ES_SUSP;
            end
            IDN_EV_RESUMED: begin
              if ((susp_q == SS_RESUMING) && ev_act) ent_d[i].st = ES_ISSUED;
            end
            default: ;
          endcase
        end
      end
    end
    // A timeout on the channel: everything issued on the die is interrupted by the reset
    // that follows. Operations accepted from this cycle on run after the reset.
    if (chan_tmo_i) begin
      for (int i = 0; i < N_ENT; i++) begin
        if ((ent_d[i].st == ES_ISSUED) || (ent_d[i].st == ES_SUSP)) begin
          ent_d[i].intr = 1'b1;
        end
      end
    end
    // Reset done: destroyed programs and erases report CUT; reads and other operations run
    // again (a read whose data was all out is complete).
    if (chan_rst_done_i) begin
      for (int i = 0; i < N_ENT; i++) begin
        if (ent_d[i].intr && ((ent_d[i].st == ES_ISSUED) || (ent_d[i].st == ES_SUSP))) begin
          if (pe_vec[i]) begin
            ent_d[i].st = ES_CUT;
          end else if (rd_vec[i] && ent_d[i].data_done) begin
            ent_d[i].st = ES_FREE;
          end else begin
            ent_d[i].st = rd_vec[i] ? ES_READY : ES_QUEUED;
          end
        end
        ent_d[i].intr      = 1'b0;
        ent_d[i].data_done = 1'b0;
      end
    end
    // Program data encoded in the buffer; a failed or aborted fetch removes the entry (its
    // CUT event is reported and its credit returned when the CUT is taken).
    if (prog_ready_valid_i) begin
      for (int i = 0; i < N_ENT; i++) begin
        if ((ent_q[i].st == ES_FETCH) && (ent_q[i].tag == prog_ready_tag_i)) begin
          ent_d[i].st = prog_ready_err_i ? ES_CUT : ES_READY;
        end
      end
    end
    // Reservations.
    if (prog_take_i) begin
      ent_d[prog_take_ent_i].st  = ES_RESV;
      taken_now[prog_take_ent_i] = 1'b1;
    end
    if (prog_done_i) begin
      ent_d[prog_done_ent_i].st   = ES_FETCH;
      ent_d[prog_done_ent_i].head = res_head_i;
    end
    if (res_take_i && !res_rt_want) begin
      ent_d[res_r].st     = ES_RESV;
      ent_d[res_r].paired = res_has_p;
      ent_d[res_r].pair   = res_p;
      taken_now[res_r]    = 1'b1;
      if (res_has_p) begin
        ent_d[res_p].st     = ES_RESV;
        ent_d[res_p].paired = 1'b1;
        ent_d[res_p].pair   = res_r;
        taken_now[res_p]    = 1'b1;
      end
    end
    if (res_done_i && !res_rt_q) begin
      ent_d[res_e0_q].st   = ES_READY;
      ent_d[res_e0_q].head = res_head_i;
      if (res_pair_q) begin
        ent_d[res_e1_q].st   = ES_READY;
        ent_d[res_e1_q].head = res_head_i;
      end
    end
    // Candidate taken by the builder, then accepted by the channel.
    if (cand_take_i && (cand_o.ck == CK_NORMAL)) begin
      ent_d[cand_o.ent0].st  = ES_PRES;
      ent_d[cand_o.ent1].st  = ES_PRES;
      taken_now[cand_o.ent0] = 1'b1;
      taken_now[cand_o.ent1] = 1'b1;
    end
    if (issued_i && (pres_c_q.ck == CK_NORMAL)) begin
      ent_d[pres_c_q.ent0].st = ES_ISSUED;
      ent_d[pres_c_q.ent1].st = ES_ISSUED;
      if (!ent_q[pres_c_q.ent0].credited) begin
        ent_d[pres_c_q.ent0].credited = 1'b1;
        cred_add += CRED_W'(1);
      end
      if (pres_c_q.merged && !ent_q[pres_c_q.ent1].credited) begin
        ent_d[pres_c_q.ent1].credited = 1'b1;
        cred_add += CRED_W'(1);
      end
    end
    // Abort: an entry that holds no slots and is not needed to follow a cache read is
    // removed; any other is left running to the channel and codec.
    if (abort_valid_i) begin
      for (int i = 0; i < N_ENT; i++) begin
        if ((ent_q[i].st == ES_QUEUED) && (ent_q[i].tag == abort_tag_i) && !taken_now[i] &&
            !(cache_pend_q && cache_rd_q && rd_vec[i])) begin
          ent_d[i].st = ES_CUT;
        end
      end
    end
    // CUT reported.
    if (cut_valid_o && cut_ready_i) begin
      ent_d[cut_idx].st = ES_FREE;
      if (!ent_q[cut_idx].credited) begin
        cred_add += CRED_W'(1);
      end
    end
    // New command.
    if (ins_valid_i) begin
      ent_d[ins_idx]            = '0;
      ent_d[ins_idx].st         = ES_QUEUED;
      ent_d[ins_idx].tag        = ins_cmd_i.tag;
      ent_d[ins_idx].kind       = ins_cmd_i.kind;
      ent_d[ins_idx].raw        = ins_cmd_i.raw;
      ent_d[ins_idx].plane_mask = ins_cmd_i.plane_mask;
      ent_d[ins_idx].block      = ins_cmd_i.block;
      ent_d[ins_idx].page       = ins_cmd_i.page;
      ent_d[ins_idx].t          = ins_cmd_i.t;
      ent_d[ins_idx].cnt        = ins_cnt;
    end
  end

  // Entries that leave this cycle (a new command only takes an entry that was free).
  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      freed[i] = v_vec[i] && (ent_d[i].st == ES_FREE);
    end
  end

  // Dependency, age and merge matrices.
  always_comb begin
    dep_d   = dep_q;
    older_d = older_q;
    mrg_d   = mrg_q;
    for (int i = 0; i < N_ENT; i++) begin
      for (int j = 0; j < N_ENT; j++) begin
        if (freed[j]) begin
          dep_d[i][j] = 1'b0;
        end
      end
    end
    if (ins_valid_i) begin
      for (int j = 0; j < N_ENT; j++) begin
        dep_d[ins_idx][j]   = ins_dep[j] && !freed[j];
        dep_d[j][ins_idx]   = 1'b0;
        older_d[j][ins_idx] = v_vec[j];
        older_d[ins_idx][j] = 1'b0;
        mrg_d[ins_idx][j]   = ins_mrg[j];
        mrg_d[j][ins_idx]   = ins_mrg[j];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Die state: suspend, cache follower, reset, reservation bookkeeping
  // ---------------------------------------------------------------------------------------
  always_comb begin
    in_reset_d   = in_reset_q;
    cache_pend_d = cache_pend_q;
    cache_rd_d   = cache_rd_q;
    susp_d       = susp_q;
    act_v_d      = act_v_q;
    act_ok_d     = act_ok_q;
    act_tag_d    = act_tag_q;
    nsusp_d      = nsusp_q;
    srd_d        = srd_q;
    pres_d       = pres_q;
    if (act_v_q && (susp_q == SS_NONE) && !(&run_q)) begin
      run_d = run_q + IDN_SUSP_RUN_W'(1);
    end else begin
      run_d = run_q;
    end
    mw_d = (mw_count && !mw_expired) ? mw_q + SCH_MWAIT_W'(1) : mw_q;
    // Events of the active program or erase.
    if (ev_valid_i && ev_act) begin
      case (ev_i.ev)
        IDN_EV_OP_DONE, IDN_EV_TIMEOUT: begin
          act_v_d = 1'b0;
          susp_d  = SS_NONE;
        end
        IDN_EV_SUSPENDED: begin
          if (susp_q == SS_SUSPENDING) begin
            susp_d = SS_SUSPENDED;
            srd_d  = '0;
          end
        end
        IDN_EV_RESUMED: begin
          if (susp_q == SS_RESUMING) begin
            susp_d = SS_NONE;
            run_d  = '0;
          end
        end
        default: ;
      endcase
    end
    if (cand_take_i) begin
      pres_d = 1'b1;
    end
    if (issued_i) begin
      pres_d = 1'b0;
      mw_d   = '0;
      case (pres_c_q.ck)
        CK_NORMAL: begin
          if (susp_q == SS_SUSPENDED) begin
            srd_d = srd_q + SCH_SRD_W'(1);
          end
          if (sch_is_destructive(pres_c_q.kind) && !act_v_q) begin
            act_v_d   = 1'b1;
            act_ok_d  = !pres_c_q.cache && !cache_pend_q;
            act_tag_d = pres_c_q.tag;
            nsusp_d   = '0;
            run_d     = '0;
          end else if (sch_is_destructive(pres_c_q.kind)) begin
            act_ok_d = 1'b0;
          end
          cache_pend_d = pres_c_q.cache;
          cache_rd_d   = (pres_c_q.kind == IDN_NOP_READ);
        end
        CK_SUSPEND: begin
          if (act_v_d) begin
            susp_d  = SS_SUSPENDING;
            nsusp_d = nsusp_q + 4'd1;
          end
        end
        CK_RESUME: begin
          if (suspv) begin
            susp_d = SS_RESUMING;
          end
        end
        default: ;
      endcase
    end
    if (chan_tmo_i) begin
      in_reset_d   = 1'b1;
      cache_pend_d = 1'b0;
    end
    if (chan_rst_done_i) begin
      in_reset_d   = 1'b0;
      cache_pend_d = 1'b0;
      susp_d       = SS_NONE;
      act_v_d      = 1'b0;
    end
  end

  always_comb begin
    res_out_d = res_out_q;
    res_rt_d  = res_rt_q;
    if (res_take_i) begin
      res_out_d = 1'b1;
      res_rt_d  = res_rt_want;
    end
    if (res_done_i) begin
      res_out_d = 1'b0;
    end
    owed_d = owed_q + cred_add - CRED_W'(credit_o);
  end

  assign credit_o = owed_q != '0;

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
      .in_reset_i     (in_reset_q),
      .pres_i         (pres_q),
      .ev_valid_i     (ev_valid_i),
      .ev_i           (ev_i),
      .chan_rst_done_i(chan_rst_done_i),
      .issued_i       (issued_i),
      .issued_ck_i    (pres_c_q.ck),
      .res_want_o     (rt_res_want),
      .res_cnt_o      (rt_cnt),
      .res_done_i     (res_done_i && res_rt_q),
      .res_head_i     (res_head_i),
      .act_o          (rt_act),
      .cand_valid_o   (rt_cand_valid),
      .cand_o         (rt_cand)
  );

  assign idle_o = (v_vec == '0) && !rt_act && !pres_q && !res_out_q;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_q        <= '0;
      dep_q        <= '0;
      older_q      <= '0;
      mrg_q        <= '0;
      in_reset_q   <= 1'b0;
      cache_pend_q <= 1'b0;
      cache_rd_q   <= 1'b0;
      susp_q       <= SS_NONE;
      act_v_q      <= 1'b0;
      act_ok_q     <= 1'b0;
      run_q        <= '0;
      nsusp_q      <= '0;
      srd_q        <= '0;
      mw_q         <= '0;
      pres_q       <= 1'b0;
      res_out_q    <= 1'b0;
      res_rt_q     <= 1'b0;
      owed_q       <= '0;
    end else begin
      ent_q        <= ent_d;
      dep_q        <= dep_d;
      older_q      <= older_d;
      mrg_q        <= mrg_d;
      in_reset_q   <= in_reset_d;
      cache_pend_q <= cache_pend_d;
      cache_rd_q   <= cache_rd_d;
      susp_q       <= susp_d;
      act_v_q      <= act_v_d;
      act_ok_q     <= act_ok_d;
      run_q        <= run_d;
      nsusp_q      <= nsusp_d;
      srd_q        <= srd_d;
      mw_q         <= mw_d;
      pres_q       <= pres_d;
      res_out_q    <= res_out_d;
      res_rt_q     <= res_rt_d;
      owed_q       <= owed_d;
    end
  end

  // Entry payload and records: datapath registers with enables.
  always_ff @(posedge clk_i) begin
    if (cand_take_i) begin
      pres_c_q <= cand_o;
    end
    if (act_v_d && !act_v_q) begin
      act_tag_q <= act_tag_d;
    end
    if (res_take_i && !res_rt_want) begin
      res_e0_q   <= res_r;
      res_e1_q   <= res_p;
      res_pair_q <= res_has_p;
    end
  end

`ifndef SYNTHESIS
  // The credit protocol bounds the queued entries; the dispatch rule bounds the rest.
  a_ins_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ins_valid_i |-> !ins_full);
  a_infl_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(infl) <= SCH_INFL);
  a_take_with_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand_take_i |-> cand_valid_o);
  a_issue_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued_i |-> pres_q);
  a_res_take_with_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_take_i |-> res_valid_o);
  a_res_done_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_done_i |-> res_out_q);
  a_prog_take_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_take_i |-> ent_prog_ok_o[prog_take_ent_i]);
  a_prog_done_resv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prog_done_i |-> (ent_q[prog_done_ent_i].st == ES_RESV));
  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q) <= N_ENT);
`endif

endmodule

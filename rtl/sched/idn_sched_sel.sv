// idn_sched_sel: entry classification, reservation and candidate choice of one die engine.
// Function: classifies the die's entries, chooses the read to reserve (the oldest eligible
//   read and its two-plane partner, at most two reserved reads ahead, only while the die
//   could run it soon) and flags the programs allowed to reserve (nothing they reach waits
//   for slots), and chooses the one candidate the die offers to its channel arbiter in the
//   dispatch order of the specification: cache follower owed; retry sequence; SUSPEND of a
//   busy die for a ready read; reads of a suspended die, then RESUME; idle die: oldest ready
//   read, else wait for a read being reserved, else the oldest ready program (merged,
//   waiting a bounded time for a partner), else the oldest eligible erase or die-wide
//   operation. At the die's turn (SCH_RD_OVT reads overtook a ready operation that is no
//   read) no read goes and none gets cache; at its program turn (SCH_PG_OVT programs
//   overtook a waiting erase, die-wide operation or read) no program gets cache and the
//   erase or die-wide operation goes before the programs. A copyback's read entry is no read
//   of the read class or for the suspend rules; its program entry, never ready in CB_WAIT,
//   is a program of the die. Offers the die's program (past a copyback heading the order
//   that cannot be granted, the next one), flags the copyback read entries allowed to be
//   reserved, picks the die's oldest pending copyback fetch.
// Latency: combinational on the entry array, the matrices and the die state registers.
// Handshakes: none (the die engine registers every choice it acts on); clk_i and rst_ni
//   only clock the assertions.
module idn_sched_sel
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W
) (
    input logic clk_i,
    input logic rst_ni,
    // Control: suspend and cache operations enabled (register and opcodes), suspend limits
    input logic opt_susp_i,
    input logic opt_cache_rd_i,
    input logic opt_cache_pg_i,
    input logic [3:0] susp_max_i,
    input logic [IDN_SUSP_RUN_W-1:0] susp_min_run_i,
    // Entries, matrices and die state
    input sch_ent_t [N_ENT-1:0] ent_i,
    input logic [N_ENT-1:0][N_ENT-1:0] dep_i,
    input logic [N_ENT-1:0][N_ENT-1:0] reach_i,
    input logic [N_ENT-1:0][N_ENT-1:0] before_i,
    input logic [N_ENT-1:0][N_ENT-1:0] mrg_i,
    input sch_dst_t dst_i,
    // Retry sequence of the die
    input logic rt_act_i,
    input logic rt_wait_i,  // request taken, the sequence has not started
    input logic rt_cand_valid_i,
    input sch_cand_t rt_cand_i,
    input logic rt_res_want_i,
    input logic [IDN_SECT_W:0] rt_cnt_i,
    // The die's read reservation is held back by its channel's share (idn_sched_share)
    input logic res_defer_i,
    // The copyback program entry that heads the die's program order waits for its read entry
    // (registered by idn_sched_res from prog_head_cb_o and the read entries' flags)
    input logic cb_wait_i,
    // Classification used by the entry update
    output logic [N_ENT-1:0] v_vec_o,  // entry in use
    output logic [N_ENT-1:0] rd_vec_o,  // read
    output logic [N_ENT-1:0] pe_vec_o,  // program or erase
    output logic suspv_o,  // an entry is suspended
    output logic quiet_o,  // nothing on or owed to the die, no reserved read
    output logic [$clog2(N_ENT+1)-1:0] infl_o,  // entries whose credit returned
    // Program reservations (to the shared order FIFO logic)
    output idn_tag_t [N_ENT-1:0] ent_tag_o,
    output logic [N_ENT-1:0][IDN_SECT_W:0] ent_cnt_o,
    output logic [N_ENT-1:0] ent_prog_q_o,  // queued program, no slots
    output logic [N_ENT-1:0] ent_prog_ok_o,  // ... allowed to reserve now
    output logic [N_ENT-1:0] ent_prog_ab_o,  // ... aborted: to be cut at its turn
    output logic [N_ENT-1:0] ent_prog_old_o,  // the program the die offers (one-hot)
    output logic [N_ENT-1:0] ent_prog_pend_o,  // program holding slots, data not yet in
    output logic prog_act_o,  // a program or erase of the die holds slots or runs
    output logic [N_ENT-1:0] ent_rd_hold_o,  // read holding slots, data not yet out
    // Copyback: read entries allowed to be reserved with their program entry; whether the
    // program offered is a copyback, and the copyback fields (its read entry's die and index)
    // of the oldest member of the program order, and whether that is a copyback program entry
    output logic [N_ENT-1:0] ent_cbr_ok_o,
    output logic prog_old_cb_o,
    output logic prog_head_cb_o,
    output logic [IDN_DIE_W-1:0] prog_old_sdie_o,
    output logic [EW-1:0] prog_old_sent_o,
    // Copyback fetch: the oldest program entry whose fetch is pending
    output logic cbf_want_o,
    output logic [EW-1:0] cbf_idx_o,
    // Read or retry reservation request
    output logic res_valid_o,
    output logic [IDN_SECT_W:0] res_cnt_o,
    output logic res_rt_want_o,  // the request is the retry's
    output logic [EW-1:0] res_r_o,  // read to reserve
    output logic [EW-1:0] res_p_o,  // its partner
    output logic res_has_p_o,
    // Candidate operation
    output logic cand_valid_o,
    output logic cand_read_o,
    output sch_cand_t cand_o,
    output logic mw_inc_o,  // count a cycle of waiting
    output logic pe_rdy_o,  // an operation that is no read is ready and fits (for the turn)
    output logic ot_rdy_o,  // an erase or die-wide operation is eligible
    output logic pg_ovt_o  // ... or a read holds slots: a program issued overtakes it
);

  // The entries at the widths of the configuration (sch_ent_fit): zero bits known as such.
  sch_ent_t [N_ENT-1:0] ent;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      ent[i] = sch_ent_fit(CFG, ent_i[i]);
    end
  end

  localparam int unsigned INFL_W = $clog2(N_ENT + 1);

  // ---------------------------------------------------------------------------------------
  // Entry classification
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] v_vec, rd_vec, pg_vec, elig, credited_vec;
  logic [N_ENT-1:0] issued_vec, susp_vec, rd_ready, pg_ready, ot_ready, rd_queued;
  logic [N_ENT-1:0] rd_resv_any, pg_wait_vec, cb_vec, rd_resv_nc, cbf_vec;
  logic [N_ENT-1:0] prog_old, po_vec;  // the die's program order (see ent_prog_old_o)

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      v_vec[i] = ent[i].st != ES_FREE;
      rd_vec[i] = ent[i].kind == IDN_NOP_READ;
      pg_vec[i] = ent[i].kind == IDN_NOP_PROGRAM;
      pe_vec_o[i] = sch_is_destructive(ent[i].kind);
      elig[i] = v_vec[i] && (dep_i[i] == '0);
      credited_vec[i] = v_vec[i] && ent[i].credited;
      issued_vec[i] = ent[i].st == ES_ISSUED;
      susp_vec[i] = ent[i].st == ES_SUSP;
      rd_ready[i] = rd_vec[i] && (ent[i].st == ES_READY);
      pg_ready[i] = pg_vec[i] && (ent[i].st == ES_READY) && elig[i];
      // An aborted queued entry (abrt: cut in the next cycle) is never offered.
      ot_ready[i] = !rd_vec[i] && !pg_vec[i] && (ent[i].st == ES_QUEUED) && elig[i] && !ent[i].abrt;
      cb_vec[i] = ent[i].cb;
      // A copyback read is reserved with its program, never by the read class.
      rd_queued[i] = rd_vec[i] && !cb_vec[i] && (ent[i].st == ES_QUEUED) && elig[i] && !ent[i].abrt;
      rd_resv_any[i] = rd_vec[i] && ((ent[i].st == ES_RESV) || (ent[i].st == ES_READY));
      rd_resv_nc[i] = rd_resv_any[i] && !cb_vec[i];
      cbf_vec[i] = pg_vec[i] && cb_vec[i] && ent[i].cbf && (ent[i].st == ES_FETCH);
      pg_wait_vec[i]  = pg_vec[i] && ((ent[i].st == ES_QUEUED) || (ent[i].st == ES_RESV) ||
                                      (ent[i].st == ES_FETCH));
    end
  end

  assign v_vec_o  = v_vec;
  assign rd_vec_o = rd_vec;

  // Oldest member of a set: no other member arrived before it (bef[i]: the entries that
  // arrived before entry i, so one AND and one OR reduction per entry).
  function automatic logic [N_ENT-1:0] oldest(logic [N_ENT-1:0] s,
                                              logic [N_ENT-1:0][N_ENT-1:0] bef);
    logic [N_ENT-1:0] r;
    for (int fi = 0; fi < N_ENT; fi++) begin
      r[fi] = s[fi] && ((s & bef[fi]) == '0);
    end
    return r;
  endfunction

  function automatic logic [EW-1:0] idx_of(logic [N_ENT-1:0] onehot);
    logic [EW-1:0] r;
    r = '0;
    for (int fi = 0; fi < N_ENT; fi++) begin
      r |= onehot[fi] ? EW'(fi) : '0;
    end
    return r;
  endfunction

  logic busy, suspv;
  logic [INFL_W-1:0] infl;
  assign busy    = |issued_vec;
  assign suspv   = |susp_vec;
  assign suspv_o = suspv;
  // A retry sequence takes the die only once no read of it holds slots: such a read waits for
  // the die, and the sequence's own reservation must never wait for slots held by it.
  // A copyback read holding slots is not waited for: it does not run during the sequence.
  assign quiet_o = !busy && !suspv && !dst_i.cache_pend && !dst_i.pres && !(|rd_resv_nc);

  always_comb begin
    infl = '0;
    for (int i = 0; i < N_ENT; i++) begin
      infl += INFL_W'(credited_vec[i]);
    end
  end

  assign infl_o = infl;

  // In-flight bound: an entry whose credit was returned stays counted while it waits to be
  // issued again after a channel reset, so it adds nothing when it is dispatched; a read that
  // would exceed the bound is passed over for one that fits (a merged pair counts two).
  logic [INFL_W-1:0] room;
  logic [N_ENT-1:0] rd_fit_vec, rd_avail, rd_avail_nc, rd_pool;
  assign room = INFL_W'(SCH_INFL) - infl;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      rd_fit_vec[i] = ent[i].credited || (ent[i].paired ? (32'(room) >= 2) : (32'(room) >= 1));
    end
    rd_avail = rd_ready & rd_fit_vec;
    // A copyback read does not make a busy die suspend and does not run while the die's
    // program or erase is suspended (the suspend window serves host reads).
    // Nor while a retry sequence holds the die: it would run at the sequence's read level (a
    // copyback read may be granted during a sequence, in the program class), and the
    // sequence does not wait for it (its slots are program-class slots).
    rd_avail_nc = rd_avail & ~cb_vec;
    // A cache follower owed is sent whatever it is: the sequence then started from its idle
    // state, at the default level, and waits for the follower (the die is not quiet).
    rd_pool = (suspv || (rt_act_i && !dst_i.cache_pend)) ? rd_avail_nc : rd_avail;
  end

  logic opt_susp, opt_cache_rd, opt_cache_pg;
  assign opt_susp     = opt_susp_i;
  assign opt_cache_rd = opt_cache_rd_i;
  assign opt_cache_pg = opt_cache_pg_i;

  // ---------------------------------------------------------------------------------------
  // Read reservation choice: the oldest eligible read (and its two-plane partner), one
  // reserved read ahead per die, and only when the die can run it soon (not behind a
  // program or erase that may not be suspended).
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] res_r_oh, res_q_oh;
  logic [EW-1:0] res_r, res_p;
  logic res_has_p, res_rd_want, res_rt_want, susp_left, resv_two;
  logic [N_ENT-1:0] rd_resv_lead;

  assign susp_left = opt_susp && (dst_i.nsusp < susp_max_i);

  // Reserved reads counted per operation: a merged pair counts once (its lower entry).
  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      rd_resv_lead[i] = rd_resv_nc[i] && (!ent[i].paired || (32'(ent[i].pair) > i));
    end
  end
  assign resv_two = (rd_resv_lead & (rd_resv_lead - N_ENT'(1))) != '0;

  always_comb begin
    res_r_oh = oldest(rd_queued, before_i);
    res_r = idx_of(res_r_oh);
    res_q_oh = oldest(rd_queued & mrg_i[res_r], before_i);
    res_p = idx_of(res_q_oh);
    res_has_p = |res_q_oh;
    res_rt_want = rt_res_want_i && !dst_i.res_out;
    // Up to two reads are reserved ahead, so a read can carry cache with a follower that
    // already holds its slots. None while a retry sequence has the die.
    res_rd_want = !dst_i.in_reset && !rt_act_i && !dst_i.res_out && (|rd_queued) && !resv_two &&
                  (!dst_i.act_v || (dst_i.act_ok && susp_left) || suspv);
    res_valid_o = res_rt_want || res_rd_want;
    res_cnt_o = res_rt_want ? rt_cnt_i : (ent[res_r].cnt + (res_has_p ? ent[res_p].cnt : '0));
  end

  assign res_rt_want_o = res_rt_want;
  assign res_r_o       = res_r;
  assign res_p_o       = res_p;
  assign res_has_p_o   = res_has_p;

  // Programs may reserve only when nothing they wait for, directly, through the block CAM
  // or through a die-wide operation, is a read without slots: quota is then never held by a
  // program that waits for a reservation.
  // A copyback read entry is reserved (with its program entry, in the destination die's
  // program order) only once it is eligible (every older entry of its block has ended): a
  // ready read is dispatched without a dependency check, and a dependency on a program
  // without slots would make the copyback hold quota while that program waits for it.
  logic [N_ENT-1:0] unres_rd;
  always_comb begin
    for (int j = 0; j < N_ENT; j++) begin
      unres_rd[j] = rd_vec[j] && (ent[j].st == ES_QUEUED);
    end
    for (int i = 0; i < N_ENT; i++) begin
      ent_tag_o[i] = ent[i].tag;
      ent_cnt_o[i] = ent[i].cnt;
      ent_prog_q_o[i] = pg_vec[i] && (ent[i].st == ES_QUEUED);
      ent_prog_ok_o[i] = ent_prog_q_o[i] && (ent[i].abrt || ((reach_i[i] & unres_rd) == '0));
      ent_prog_ab_o[i] = ent_prog_q_o[i] && ent[i].abrt;
      // An aborted read entry too: it is cut at its turn, which comes once it is eligible.
      ent_cbr_ok_o[i] = rd_vec[i] && cb_vec[i] && (ent[i].st == ES_QUEUED) && elig[i] &&
                        (ent[i].cbsd || prog_old[i]);
      ent_prog_pend_o[i] = pg_vec[i] && !ent[i].data_done &&
                           ((ent[i].st == ES_RESV) || (ent[i].st == ES_FETCH) ||
                            (ent[i].st == ES_CB_WAIT) ||
                            (ent[i].st == ES_READY) || (ent[i].st == ES_PRES) ||
                            (ent[i].st == ES_ISSUED));
      // A copyback read counts in its channel's share only from its issue (its chain is
      // program class, reserved at the copyback's grant, maybe long before its die is free).
      ent_rd_hold_o[i] = rd_vec[i] && !ent[i].data_done &&
                         (cb_vec[i] ? (ent[i].st == ES_ISSUED) :
                                      ((ent[i].st == ES_RESV) || (ent[i].st == ES_READY) ||
                                       (ent[i].st == ES_PRES) || (ent[i].st == ES_ISSUED)));
    end
  end

  // Programs of a die reserve in command order (the reservation unit takes only the one the
  // die offers). A copyback takes part in the program order of both its dies: its program
  // entry is a program of the destination die, and its read entry holds the source die's
  // place (the copyback is granted only while its read entry is the oldest; on one die the
  // program entry holds it).
  // A copyback that heads the order and cannot be granted yet does not hold the die's other
  // programs: while the oldest member is a copyback read entry (its copyback is offered by
  // the destination die), or a copyback program entry whose read entry may not be reserved
  // yet (cb_wait_i), the die offers its oldest queued program that is no copyback, if it
  // reaches (reach matrix: block CAM and die-wide operations) no member of the order. So
  // same-block order and the die-wide order are kept, the programs that are no copyback stay
  // in command order among themselves, and the copyback keeps its place (it is the oldest
  // member until its own grant). An aborted head is offered, to be cut at its turn.
  // Timing: the second oldest-member choice runs beside the first, and the offer is a
  // two-way mux of the two; cb_wait_i is a register (two cycles old).
  logic [N_ENT-1:0] plain_q, plain_old, ovt_vec, prog_off;
  logic head_cb, head_cbp, head_ab, ovt_ok, prog_ovt;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      po_vec[i] = ent_prog_q_o[i] ||
                  (rd_vec[i] && cb_vec[i] && !ent[i].cbsd && (ent[i].st == ES_QUEUED));
      plain_q[i] = ent_prog_q_o[i] && !cb_vec[i];
      ovt_vec[i] = ent_prog_ok_o[i] && ((reach_i[i] & po_vec) == '0);
    end
  end
  assign prog_old  = oldest(po_vec, before_i);
  assign plain_old = oldest(plain_q, before_i);

  always_comb begin
    head_cb  = 1'b0;
    head_cbp = 1'b0;
    head_ab  = 1'b0;
    for (int i = 0; i < N_ENT; i++) begin
      head_cb |= prog_old[i] && ent[i].cb;
      head_cbp |= prog_old[i] && ent[i].cb && pg_vec[i];
      head_ab |= prog_old[i] && ent[i].abrt;
    end
  end

  assign ovt_ok = (plain_old & ovt_vec) != '0;
  assign prog_ovt = head_cb && !head_ab && ovt_ok && (!head_cbp || cb_wait_i);
  assign prog_off = prog_ovt ? plain_old : prog_old;
  assign ent_prog_old_o = prog_off;
  assign prog_head_cb_o = head_cbp;

  always_comb begin
    prog_old_cb_o   = head_cb && !prog_ovt;
    prog_old_sdie_o = '0;
    prog_old_sent_o = '0;
    for (int i = 0; i < N_ENT; i++) begin
      prog_old_sdie_o |= prog_old[i] ? ent[i].sdie : '0;
      prog_old_sent_o |= prog_old[i] ? ent[i].sent : '0;
    end
  end

  // Pending copyback fetches leave the die oldest first.
  logic [N_ENT-1:0] cbf_oh;
  assign cbf_oh     = oldest(cbf_vec, before_i);
  assign cbf_want_o = cbf_vec != '0;
  assign cbf_idx_o  = idx_of(cbf_oh);

  // A program or erase holds slots or runs on the die: a program reserved now would wait for
  // it (the reservation unit prefers dies without one).
  logic [N_ENT-1:0] pe_act;
  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      pe_act[i] = pe_vec_o[i] && ((ent[i].st == ES_RESV) || (ent[i].st == ES_FETCH) ||
                                  (ent[i].st == ES_READY) || (ent[i].st == ES_PRES) ||
                                  (ent[i].st == ES_ISSUED) || (ent[i].st == ES_SUSP) ||
                                  (ent[i].st == ES_CB_WAIT));
    end
  end
  assign prog_act_o = pe_act != '0;

  // ---------------------------------------------------------------------------------------
  // Candidate operation
  // ---------------------------------------------------------------------------------------
  logic [N_ENT-1:0] c_rd_oh, c_pg_oh, c_pgp_oh, c_ot_oh;
  logic [EW-1:0] c_rd, c_rd_p, c_pg, c_pg_p, c_ot;
  logic c_pg_wait, mw_expired, can_susp, rd_wait;
  logic rd_resv_out;  // the die's read reservation is at the buffer manager
  logic rd_fits, pg_fits, ot_fits, ot_wait, ot_rdy, pg_cred, rd_follow, pg_follow, fw_wait;

  always_comb begin
    c_rd_oh = oldest(rd_pool, before_i);
    c_rd = idx_of(c_rd_oh);
    c_rd_p = ent[c_rd].pair;
    c_pg_oh = oldest(pg_ready, before_i);
    c_pg = idx_of(c_pg_oh);
    c_pgp_oh = oldest(pg_ready & mrg_i[c_pg], before_i);
    c_pg_p = idx_of(c_pgp_oh);
    c_ot_oh = oldest(ot_ready, before_i);
    c_ot = idx_of(c_ot_oh);
    c_pg_wait = (c_pgp_oh == '0) && ((pg_wait_vec & mrg_i[c_pg]) != '0);
    mw_expired = &dst_i.mw;
    rd_resv_out = dst_i.res_out && !dst_i.res_rt;
    rd_wait = res_rd_want || rd_resv_out;
    rd_fits = rd_pool != '0;
    pg_fits = 32'(infl) + 32'(!ent[c_pg].credited) +
              32'((c_pgp_oh != '0) && !ent[c_pg_p].credited) <= SCH_INFL;
    ot_fits = 32'(infl) + 32'(!ent[c_ot].credited) <= SCH_INFL;
    ot_wait = ot_ready != '0;
    pg_cred = (pg_ready != '0) && ent[c_pg].credited;
    ot_rdy = ot_wait && ot_fits;
    // A cache operation needs another operation of its kind to follow it, one that already
    // holds its slots (read) or its data (program): the die is then never pinned to a
    // follower that waits for a reservation.
    rd_follow = ((rd_ready & ~c_rd_oh & ~(ent[c_rd].paired ? (N_ENT'(1) << c_rd_p) : '0)) != '0);
    pg_follow = ((pg_ready & ~c_pg_oh & ~c_pgp_oh) != '0);
    // A ready read with no follower yet waits a bounded time while the next read of the die
    // is being reserved, so that it can carry cache.
    // A reservation held back by the channel share is not waited for: the read runs now.
    // Nor at the die's turn: the follower then carries no cache.
    fw_wait = opt_cache_rd && !rd_follow && !mw_expired && !dst_i.pe_turn &&
              ((res_rd_want && !res_defer_i) || rd_resv_out);
    can_susp = opt_susp && dst_i.act_v && dst_i.act_ok && (dst_i.susp == SS_NONE) &&
               (dst_i.nsusp < susp_max_i) && (dst_i.run >= susp_min_run_i) &&
               !dst_i.cache_pend && !rt_act_i;
  end

  // Normal candidate from queue entries.
  function automatic sch_cand_t mk_cand(sch_ent_t a, idn_tag_t tb, idn_slot_t hb, logic [1:0] pmb,
                                        logic [EW-1:0] ia, logic [EW-1:0] ib, logic merged);
    sch_cand_t c;
    logic      a_first;
    logic      unused_fields;  // entry fields a candidate does not carry
    unused_fields = ^{a.st, a.cnt, a.paired, a.pair, a.credited, a.intr, a.data_done, a.abrt,
                      a.cb, a.sdie, a.sent, a.cbsd, a.cbf, a.cbok};
    a_first = !merged || a.plane_mask[0];
    c = '0;
    c.ck = CK_NORMAL;
    c.kind = a.kind;
    c.raw = a.raw;
    c.plane_mask = merged ? (a.plane_mask | pmb) : a.plane_mask;
    c.block = a.block;
    c.page = a.page;
    c.t = a.t;
    c.tag[0] = a_first ? a.tag : tb;
    c.tag[1] = !merged ? a.tag : (a_first ? tb : a.tag);
    c.head = a_first ? a.head : hb;
    c.head1 = a_first ? hb : a.head;
    c.use_ram = 1'b1;
    c.merged = merged;
    c.ent0 = ia;
    c.ent1 = merged ? ib : ia;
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

  // The candidate is chosen in two steps: the priority rules below pick its source (a
  // queue read, a queue program, another queue entry, the retry sequence, a suspend or a
  // resume), and the normal candidate is then made from the one entry (and partner) that
  // source names. The three queue choices share one read of the entry array: its index
  // mux follows the source choice, so the array is muxed once rather than once per kind.
  typedef enum logic [2:0] {
    CS_RD   = 3'd0,
    CS_PG   = 3'd1,
    CS_OT   = 3'd2,
    CS_RT   = 3'd3,
    CS_SUSP = 3'd4,
    CS_RES  = 3'd5
  } cand_src_e;

  logic mw_count;
  logic cand_cache;
  cand_src_e cand_src;
  logic [EW-1:0] n_a, n_b;
  logic n_merged;
  sch_cand_t norm_cand;

  always_comb begin
    cand_valid_o = 1'b0;
    cand_src     = CS_RD;
    cand_cache   = 1'b0;
    mw_count     = 1'b0;
    if (dst_i.pres || dst_i.in_reset) begin
      cand_valid_o = 1'b0;
    end else if (dst_i.cache_pend) begin
      // The channel waits for the follower of a cache operation: offer only that kind.
      if (dst_i.cache_rd && rd_fits && fw_wait && !rt_act_i) begin
        mw_count = 1'b1;
      end else if (dst_i.cache_rd && rd_fits) begin
        cand_valid_o = 1'b1;
        cand_src     = CS_RD;
        cand_cache   = opt_cache_rd && rd_follow && !rt_act_i && !dst_i.pe_turn;
      end else if (!dst_i.cache_rd && (pg_ready != '0) && pg_fits) begin
        cand_valid_o = 1'b1;
        cand_src     = CS_PG;
        cand_cache   = opt_cache_pg && pg_follow && !rt_act_i && !dst_i.pg_turn;
      end
    end else if (rt_act_i) begin
      if (rt_cand_valid_i) begin
        cand_valid_o = 1'b1;
        cand_src     = CS_RT;
      end else if (rt_wait_i && rd_fits && !busy && !suspv) begin
        // Reads that hold slots run before the sequence takes the die (no cache).
        cand_valid_o = 1'b1;
        cand_src     = CS_RD;
      end else if (!busy && suspv && (dst_i.susp == SS_SUSPENDED)) begin
        // Retry sequences wait for a quiet die: finish the suspended operation first.
        cand_valid_o = 1'b1;
        cand_src     = CS_RES;
      end
    end else if (busy) begin
      if (can_susp && (rd_avail_nc != '0)) begin
        cand_valid_o = 1'b1;
        cand_src     = CS_SUSP;
      end
    end else if (suspv) begin
      if (dst_i.susp == SS_SUSPENDED) begin
        if (rd_fits && (32'(dst_i.srd) < SCH_SUSP_READS)) begin
          cand_valid_o = 1'b1;
          cand_src     = CS_RD;
        end else if ((rd_resv_nc == '0) || (32'(dst_i.srd) >= SCH_SUSP_READS)) begin
          cand_valid_o = 1'b1;
          cand_src     = CS_RES;
        end
      end
    end else if (rd_fits && fw_wait) begin
      mw_count = 1'b1;
    end else if (rd_fits && !dst_i.pe_turn) begin
      cand_valid_o = 1'b1;
      cand_src     = CS_RD;
      cand_cache   = opt_cache_rd && rd_follow;
    end else if (rd_wait && !mw_expired && !dst_i.pe_turn) begin
      // Reads first: hold programs and erases while the oldest read is being reserved. At
      // the die's turn (SCH_RD_OVT reads overtook a ready operation that is no read, a
      // registered flag) the oldest ready program, else the oldest other operation, goes.
      mw_count = 1'b1;
    end else if (dst_i.pg_turn && ot_wait && (ot_fits || !pg_cred)) begin
      // The die's program turn: SCH_PG_OVT programs overtook the eligible erase or die-wide
      // operation (a registered flag), which now goes before them, once it fits the
      // in-flight bound: no program takes the room meanwhile, but one whose credit already
      // returned (it waits to be issued again after a channel reset) takes none and goes.
      cand_valid_o = ot_fits;
      cand_src     = CS_OT;
    end else if ((pg_ready != '0) && pg_fits && (!c_pg_wait || mw_expired)) begin
      cand_valid_o = 1'b1;
      cand_src     = CS_PG;
      cand_cache   = opt_cache_pg && pg_follow && !dst_i.pg_turn;
    end else if ((pg_ready != '0) && c_pg_wait) begin
      mw_count = 1'b1;
    end else if (ot_rdy) begin
      cand_valid_o = 1'b1;
      cand_src     = CS_OT;
    end
  end

  // Entry (and partner) of the normal candidate: a read's partner is the one it was reserved
  // with, a program's the oldest ready merge partner; another kind has none.
  always_comb begin
    case (cand_src)
      CS_PG: begin
        n_a      = c_pg;
        n_b      = c_pg_p;
        n_merged = c_pgp_oh != '0;
      end
      CS_OT: begin
        n_a      = c_ot;
        n_b      = c_ot;
        n_merged = 1'b0;
      end
      default: begin
        n_a      = c_rd;
        n_b      = c_rd_p;
        n_merged = ent[c_rd].paired;
      end
    endcase
  end

  assign norm_cand = mk_cand(
      ent[n_a], ent[n_b].tag, ent[n_b].head, ent[n_b].plane_mask, n_a, n_b, n_merged
  );

  always_comb begin
    case (cand_src)
      CS_RT:   cand_o = rt_cand_i;
      CS_SUSP: cand_o = mk_susp_cand(CK_SUSPEND, dst_i.act_tag);
      CS_RES:  cand_o = mk_susp_cand(CK_RESUME, dst_i.act_tag);
      default: begin
        cand_o       = norm_cand;
        cand_o.cache = cand_cache;
      end
    endcase
    cand_read_o = (cand_o.kind == IDN_NOP_READ);
  end

  assign mw_inc_o = mw_count && !mw_expired;

  // A ready operation that is no read, which the idle branch would offer once no read goes
  // first: the die state counts the reads issued meanwhile and registers the turn.
  assign pe_rdy_o = ((pg_ready != '0) && pg_fits) || ot_rdy;

  // An operation that a program issued now overtakes: an eligible erase or die-wide
  // operation, or a read that holds its slots (a program of a cache chain goes before it),
  // whether or not it fits the in-flight bound now; the die state counts such programs and
  // registers the program turn.
  assign ot_rdy_o = ot_wait;
  assign pg_ovt_o = ot_wait || ((rd_ready & ~cb_vec) != '0);

  // The counts themselves are the die state's: the choice reads only the registered turns.
  logic unused_ovt;
  assign unused_ovt = ^{dst_i.ovt, dst_i.pgo};

`ifndef SYNTHESIS
  // At the die's turn an idle die offers no read but the cache follower it owes, and that
  // follower carries no cache (so at most SCH_RD_OVT + 2 reads overtake, see idn_sched_die).
  a_turn_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && dst_i.pe_turn && (cand_o.ck == CK_NORMAL) && cand_read_o &&
    !rt_act_i && !suspv |-> dst_i.cache_pend && !cand_o.cache);
  // At the program turn a program carries no cache, and an idle die with a ready erase or
  // die-wide operation offers no program (so at most SCH_PG_OVT + 2 programs overtake it,
  // see idn_sched_die).
  a_pg_turn_no_cache :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && dst_i.pg_turn && (cand_o.ck == CK_NORMAL) &&
    (cand_o.kind == IDN_NOP_PROGRAM) |-> !cand_o.cache);
  a_pg_turn_ot_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && dst_i.pg_turn && ot_wait && (cand_o.ck == CK_NORMAL) && !dst_i.cache_pend &&
    !rt_act_i && !busy && !suspv |-> (cand_o.kind != IDN_NOP_PROGRAM) || !ot_fits);
  // Selections of the oldest member of a set are one-hot.
  a_rd_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(c_rd_oh) && $onehot0(res_r_oh));
  a_pg_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      c_pg_oh
  ) && $onehot0(
      c_pgp_oh
  ) && $onehot0(
      c_ot_oh
  ) && $onehot0(
      res_q_oh
  ));
  // Nothing is offered while a build is pending or the channel is in reset.
  a_no_cand_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o |-> !dst_i.pres && !dst_i.in_reset);
  // A queue entry offered is ready: a read or program holds its slots (and its data), any
  // other kind is queued and eligible; a merged candidate's partner too.
  a_cand_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && (cand_o.ck == CK_NORMAL) |->
      ((rd_vec[cand_o.ent0] || pg_vec[cand_o.ent0]) ? (ent[cand_o.ent0].st == ES_READY) :
                                                      (ent[cand_o.ent0].st == ES_QUEUED)) &&
      elig[cand_o.ent0] && (!cand_o.merged || (ent[cand_o.ent1].st == ES_READY)));
  // Cache only with a follower that holds its slots (read) or its data (program).
  a_cache_follower :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && cand_o.cache |-> (cand_read_o ? rd_follow : pg_follow));
  // A die that owes a cache follower offers only an operation of that kind.
  a_follower_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && dst_i.cache_pend |->
      (cand_o.ck == CK_NORMAL) && (cand_read_o == dst_i.cache_rd));
  // The in-flight bound holds for what is offered.
  a_cand_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && (cand_o.ck == CK_NORMAL) |->
      32'(infl) + 32'(!ent[cand_o.ent0].credited) +
      32'(cand_o.merged && !ent[cand_o.ent1].credited) <= SCH_INFL);
  // A read reservation names the oldest eligible queued read, and at most two reads are
  // reserved ahead.
  a_res_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_o && !res_rt_want |->
      rd_queued[res_r] && (!res_has_p || rd_queued[res_p]) && !resv_two);
  // A program allowed to reserve reaches no read without slots.
  for (genvar i = 0; i < N_ENT; i++) begin : g_sva_prog
    a_prog_ok :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_prog_ok_o[i] |-> ent_prog_q_o[i] && (ent[i].abrt || ((reach_i[i] & unres_rd) == '0)));
  end
  // A copyback's program entry in CB_WAIT is never ready, a partner or a follower, and its
  // read entry is never reserved by the read class.
  a_cb_wait_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && (cand_o.ck == CK_NORMAL) |->
      (ent[cand_o.ent0].st != ES_CB_WAIT) && (ent[cand_o.ent1].st != ES_CB_WAIT));
  // A copyback read holds slots only once eligible, as every read reserved by the read class.
  a_cb_read_ready_elig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_ready & ~elig) == '0);
  a_cb_read_not_read_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_valid_o && !res_rt_want |-> !cb_vec[res_r] && (!res_has_p || !cb_vec[res_p]));
  a_cb_no_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && (cand_o.ck == CK_NORMAL) && cand_o.merged |->
      !cb_vec[cand_o.ent0] && !cb_vec[cand_o.ent1]);
  a_cb_susp_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_o && (cand_o.ck == CK_NORMAL) && cand_read_o &&
    (suspv || (rt_act_i && !dst_i.cache_pend)) |->
      !cb_vec[cand_o.ent0]);
  a_cbf_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cbf_oh) && $onehot0(prog_old));
  // One oldest member of the die's program order, and one exactly when it has members.
  a_prog_old :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      ent_prog_old_o
  ) && ((ent_prog_old_o & ~po_vec) == '0) && ((ent_prog_old_o != '0) == (po_vec != '0)));
  // A program offered past the oldest member overtakes only a copyback entry that heads the
  // order; it is no copyback, and it waits for no member of the order.
  a_prog_ovt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ent_prog_old_o != prog_old) |->
      head_cb && ((ent_prog_old_o & cb_vec) == '0) && ((ent_prog_old_o & ovt_vec) != '0));
`endif

endmodule

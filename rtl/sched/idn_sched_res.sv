// idn_sched_res: buffer reservations of the die scheduler.
// Function: one reservation outstanding at the buffer manager at a time, and only one that
//   the buffer grants at once: two classes, each all-or-nothing and in order within itself.
//   Reads: the read or retry request of one die, chosen round-robin into the read head
//   (dies with channel-share priority first), which waits until its count fits the free
//   slots (without priority: and leaves MAX_RD free). Programs: each die offers its oldest
//   queued program; the program head is chosen among the idle dies whose channel holds the
//   fewest programs with slots and data not yet in (round-robin; every FAIR_EVERY-th take
//   over all offering dies) once some offer fits, and waits until it fits the free slots and
//   the program room. The classes alternate when both fit; after PG_OVT read grants while a
//   program fits the room, reads but a retry's are held until a program is taken. A
//   program's chain goes on as a fetch request. A copyback is a program of its destination
//   die whose head also needs its read entry (source die) allowed to be reserved; its done
//   pulse or cut goes to both dies, and its chain to the head RAM instead of the fetch queue.
// Latency: a read or program is chosen into its head one cycle before it can be taken (a
//   copyback head two); a request is taken in the cycle it is chosen and registered to
//   res_req_o; the die sees its take pulse then and its done pulse with the head in the
//   cycle the response is accepted. The program choice's channel counts lag two registers.
// Handshakes: res_req_o and res_rsp_i valid/ready; fetch_o valid/ready (FIFO output);
//   take and done pulses to the dies.
module idn_sched_res
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH,
    localparam int unsigned N_ENT = CFG.DIE_Q_DEPTH + SCH_INFL,
    localparam int unsigned EW = SCH_ENT_W,
    localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Die views and pulses
    input  idn_tag_t     [NUM_DIES-1:0][    N_ENT-1:0]               ent_tag_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0][IDN_SECT_W:0] ent_cnt_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_q_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_ok_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_ab_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_old_i,
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_prog_pend_i,
    input  logic         [NUM_DIES-1:0]                              prog_act_i,
    // Copyback: read entries allowed to be reserved, whether the offer is a copyback, the
    // program order's oldest member's read entry and whether it is a copyback program entry,
    // and that copyback's wait for its read entry (registered, to the die)
    input  logic         [NUM_DIES-1:0][    N_ENT-1:0]               ent_cbr_ok_i,
    input  logic         [NUM_DIES-1:0]                              prog_old_cb_i,
    input  logic         [NUM_DIES-1:0]                              prog_head_cb_i,
    output logic         [NUM_DIES-1:0]                              cb_wait_o,
    input  logic         [NUM_DIES-1:0][IDN_DIE_W-1:0]               prog_old_sdie_i,
    input  logic         [NUM_DIES-1:0][       EW-1:0]               prog_old_sent_i,
    output logic         [NUM_DIES-1:0]                              cbr_cut_o,
    output logic         [NUM_DIES-1:0]                              cbr_done_o,
    output logic         [      EW-1:0]                              cbr_cut_ent_o,
    output logic         [      EW-1:0]                              cbr_done_ent_o,
    // ... and its chain, to the head RAM (tag-indexed)
    output logic                                                     cb_head_valid_o,
    output idn_tag_t                                                 cb_head_tag_o,
    input  logic         [NUM_DIES-1:0]                              rd_valid_i,
    input  logic         [NUM_DIES-1:0][ IDN_SECT_W:0]               rd_cnt_i,
    input  logic         [NUM_DIES-1:0]                              rd_pri_i,
    input  logic         [NUM_DIES-1:0]                              rd_rt_i,
    output logic         [NUM_DIES-1:0]                              rd_defer_o,
    output logic         [NUM_DIES-1:0]                              rd_take_o,
    output logic         [NUM_DIES-1:0]                              rd_done_o,
    output logic         [NUM_DIES-1:0]                              prog_take_o,
    output logic         [      EW-1:0]                              prog_take_ent_o,
    output logic         [NUM_DIES-1:0]                              prog_done_o,
    output logic         [      EW-1:0]                              prog_done_ent_o,
    output idn_slot_t                                                head_o,
    // Buffer manager
    output idn_res_req_t                                             res_req_o,
    output logic                                                     res_req_valid_o,
    input  logic                                                     res_req_ready_i,
    input  idn_res_rsp_t                                             res_rsp_i,
    input  logic                                                     res_rsp_valid_i,
    output logic                                                     res_rsp_ready_o,
    input  logic         [IDN_SLOT_W:0]                              buf_free_i,
    input  logic         [IDN_SLOT_W:0]                              buf_prog_room_i,
    // Program fetch requests (completed from the command store by the caller)
    output logic                                                     fetch_valid_o,
    input  logic                                                     fetch_ready_i,
    output idn_tag_t                                                 fetch_tag_o,
    output idn_slot_t                                                fetch_head_o
);

  localparam int unsigned FETCH_Q = 4;
  // Largest read reservation (two planes of a full page). A read without channel priority
  // leaves that many slots free for one that has it, when the buffer holds at least four
  // such reads (datacenter; the boot buffer holds only two).
  localparam int unsigned MAX_RD = CFG.PLANES * idn_pkg::idn_spp(CFG);
  localparam int unsigned NP_KEEP = (CFG.BUF_SECTORS >= 4 * MAX_RD) ? MAX_RD : 0;

  typedef struct packed {
    idn_tag_t  tag;
    idn_slot_t head;
  } fq_t;

  // ---------------------------------------------------------------------------------------
  // Program head. Each die offers its oldest queued program (allowed to reserve, or aborted:
  // cut at its turn), so a die's programs reserve in command order and a program that
  // holds quota still waits only for its die and channel. Across dies the head goes to a
  // die without a program or erase that holds slots or runs (one reserved behind it waits
  // for it, a page time and tPROG) on the channel that holds the fewest programs with slots
  // whose data is not yet in (reserved, being fetched, ready or being written to the die):
  // a channel's next page is then fetched about when its bus needs it, on a die that can
  // take it, instead of the quota filling with pages of channels that are busy for a long
  // time while another channel's bus has nothing to do.
  // After a program of at most one plane's sectors is granted, the next head goes to the
  // same die if it offers (once, not after a head chosen so itself): two single-plane
  // programs of a page reserve back to back, as in command order, and can be merged. After
  // every FAIR_EVERY - 1 programs taken, the next head is chosen round-robin over all
  // offering dies with its own pointer, so a die that keeps offering is taken within
  // FAIR_EVERY * NUM_DIES takes. The head is chosen while the port is free and the program
  // of at least one offering die fits the free count and the program room, so the choice
  // sees the channels as they are when a grant can follow (a die granted last offers its
  // next program by then); the head then waits until it fits like any program and is not
  // overtaken by another program.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DPC = CFG.DIES_PER_CH;
  localparam int unsigned SPP = idn_pkg::idn_spp(CFG);
  localparam int unsigned FAIR_EVERY = 16;
  localparam int unsigned FAIR_W = $clog2(FAIR_EVERY);
  localparam int unsigned DPEND_W = $clog2(N_ENT + 1);
  localparam int unsigned CPEND_W = $clog2(DPC * N_ENT + 1);
  // Ranks: an idle die on a channel with 0, 1, or 2 or more such programs; a die on which a
  // program or erase holds slots or runs (a program reserved there waits for it), or whose
  // offer is a copyback whose source die is so.
  localparam int unsigned RANKS = 4;
  localparam int unsigned RANK_W = $clog2(RANKS);

  if (FAIR_EVERY != (1 << FAIR_W)) begin : g_check_fair
    $fatal(1, "idn_sched_res: FAIR_EVERY must be a power of two");
  end

  // Per die and per channel: programs holding slots whose data is not yet in (registered;
  // the channel count is two cycles behind the entries, a take is masked meanwhile).
  logic [NUM_DIES-1:0][DPEND_W-1:0] dpend_d, dpend_q;
  logic [CFG.NUM_CH-1:0][CPEND_W-1:0] cpend_d, cpend_q;
  logic [NUM_DIES-1:0][RANK_W-1:0] die_rank;
  // A die whose offer is a copyback whose source die is busy so (registered from the offer's
  // registered copyback fields below): the copyback's read would wait there, its slots
  // held against the program quota, so the offer ranks as a busy die's. A rank is only a
  // preference (the fair turn still takes every offering die), so it delays no copyback for
  // good.
  logic [NUM_DIES-1:0] cb_sact_q;
  logic [NUM_DIES-1:0] act_q;

  for (genvar d = 0; d < NUM_DIES; d++) begin : g_dpend
    idn_popcount #(
        .WIDTH(N_ENT)
    ) u_dpend (
        .in_i (ent_prog_pend_i[d]),
        .cnt_o(dpend_d[d])
    );
  end

  always_comb begin
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      cpend_d[c] = '0;
      for (int l = 0; l < DPC; l++) begin
        cpend_d[c] += CPEND_W'(dpend_q[c*DPC+l]);
      end
    end
    for (int d = 0; d < NUM_DIES; d++) begin
      if (act_q[d] || cb_sact_q[d]) begin
        die_rank[d] = RANK_W'(RANKS - 1);
      end else if (32'(cpend_q[d/DPC]) >= RANKS - 2) begin
        die_rank[d] = RANK_W'(RANKS - 2);
      end else begin
        die_rank[d] = RANK_W'(cpend_q[d/DPC]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dpend_q <= '0;
      cpend_q <= '0;
      act_q   <= '0;
    end else begin
      dpend_q <= dpend_d;
      cpend_q <= cpend_d;
      act_q   <= prog_act_i;
    end
  end

  // Offers (registered: the head is checked again against the live entries). A die taken in
  // the last two cycles is masked: its take acts on its entries one cycle after the take, so
  // its offer still names the entry taken.
  logic [NUM_DIES-1:0] pr_off_q, tk1_q, tk2_q, pr_req, pr_sel, pr_rank_req, pr_fair_req;
  logic [NUM_DIES-1:0] pr_rank_gnt, pr_fair_gnt, off_fit_d, off_fit_q, pr_off_d;
  logic [NUM_DIES-1:0] off_room_d, off_room_q;
  logic [NUM_DIES-1:0][IDN_SECT_W:0] off_cnt_d;
  logic [DW-1:0] pr_rank_idx, pr_fair_idx, pr_idx;
  logic [ RANKS-1:0] rank_any;
  logic [RANK_W-1:0] rank_low;
  logic [FAIR_W-1:0] fair_cnt_q;
  logic ph_v_q, ph_open, ph_load, fair_turn, ph_live, free_slot;
  logic stk_v_q, ph_stk_q, stk_turn;
  logic [DW-1:0] ph_die_q, stk_die_q;
  logic [EW-1:0] ph_ent_q, ph_ent_d;
  // The head's copyback fields: its read entry (source die and index).
  logic ph_cb_q;
  logic [DW-1:0] ph_sdie_q;
  logic [EW-1:0] ph_sent_q;
  logic ph_src_ok, ph_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pr_off_q   <= '0;
      off_fit_q  <= '0;
      off_room_q <= '0;
      tk1_q      <= '0;
      tk2_q      <= '0;
    end else begin
      pr_off_q   <= pr_off_d;
      off_fit_q  <= off_fit_d;
      off_room_q <= off_room_d;
      tk1_q      <= prog_take_o;
      tk2_q      <= tk1_q;
    end
  end

  // Sector count of each die's offer (an AND-OR over the one-hot oldest entry), and whether
  // it fits the free count and the program room, registered with the offer: the fit that
  // opens a choice is one cycle older than the counts. Timing: the buffer manager's counts
  // arrive late in the cycle, and a compare per die, the OR over the dies, the rank choice
  // and the entry mux after them do not fit one cycle. The older fit only decides when a
  // choice opens: the counts only grow between grants, and in the cycle after a grant (when
  // the fit may still see the counts before it) the head chosen waits until its count fits
  // the live counts like any program, so no request ever exceeds them.
  // A die whose oldest program is a copyback offers it only while its read entry may be
  // reserved: a head that cannot go live would be chosen again at once (its die keeps its
  // rank) and keep the other dies' programs from the port. The copyback fields of each
  // die's oldest program and the read entries' flags are registered for this offer (one
  // cycle old: a stale offer is dropped by the live check of the head, a stale hold-back
  // lasts one cycle), so the offer does not wait for the dies' selection and a mux across
  // the dies in one cycle.
  logic [NUM_DIES-1:0] oc_cb_q, src_ok, oc_hcb_q, oc_rok, cb_wait_q;
  logic [NUM_DIES-1:0][DW-1:0] oc_sdie_q;
  logic [NUM_DIES-1:0][EW-1:0] oc_sent_q;
  logic [NUM_DIES-1:0][N_ENT-1:0] cbr_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_cb_q   <= '0;
      oc_hcb_q  <= '0;
      oc_sdie_q <= '0;
      oc_sent_q <= '0;
      cbr_ok_q  <= '0;
      cb_wait_q <= '0;
      cb_sact_q <= '0;
    end else begin
      oc_cb_q   <= prog_old_cb_i;
      oc_hcb_q  <= prog_head_cb_i;
      cbr_ok_q  <= ent_cbr_ok_i;
      cb_wait_q <= oc_hcb_q & ~oc_rok;
      for (int d = 0; d < NUM_DIES; d++) begin
        oc_sdie_q[d] <= DW'(prog_old_sdie_i[d]);
        oc_sent_q[d] <= prog_old_sent_i[d];
        cb_sact_q[d] <= oc_cb_q[d] && act_q[oc_sdie_q[d]];
      end
    end
  end

  // The copyback fields are those of the oldest member of the die's program order. A die
  // offers a younger program instead while that member is a copyback that cannot be granted
  // (idn_sched_sel): for a copyback program entry, while its read entry may not be reserved,
  // which comes back to the die registered (cb_wait_o, two cycles behind the entries; a
  // program chosen in those two cycles is dropped as stale once its die offers the copyback,
  // unless it was taken at once).
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      oc_rok[d] = cbr_ok_q[oc_sdie_q[d]][oc_sent_q[d]];
      src_ok[d] = !oc_cb_q[d] || oc_rok[d];
    end
  end

  assign cb_wait_o = cb_wait_q;

  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      pr_off_d[d]  = ((ent_prog_old_i[d] & ent_prog_ok_i[d]) != '0) && src_ok[d];
      off_cnt_d[d] = '0;
      for (int i = 0; i < N_ENT; i++) begin
        off_cnt_d[d] |= ent_prog_old_i[d][i] ? ent_cnt_i[d][i] : '0;
      end
      off_room_d[d] = pr_off_d[d] && ((IDN_SLOT_W + 1)'(off_cnt_d[d]) <= buf_prog_room_i);
      off_fit_d[d]  = off_room_d[d] && ((IDN_SLOT_W + 1)'(off_cnt_d[d]) <= buf_free_i);
    end
  end

  // A fit one cycle old loses the port to a read that fits the live counts in the same
  // cycle, and with reads asking on every free port the free count may reach the program's
  // count only in such cycles: each read grant then takes the slots the program waited for.
  // So once an offer's fit met a port held by a read (rd_ovt_q, registered), the next
  // choice opens on the offers alone, the head is in place at the next fit, and its turn
  // (prog_turn_q) gives it that fit before the reads (rd_ovt_q is set below).
  // A hold of the read grants (rd_hold, below) opens the choice on the offers that fit the
  // program room alone, as rd_ovt_q does on all offers.
  logic rd_ovt_q, rd_ovt_d, pg_hold;
  assign ph_open = !ph_v_q && free_slot &&
                   (((off_fit_q | (pr_off_q & {NUM_DIES{rd_ovt_q}}) |
                      (off_room_q & {NUM_DIES{pg_hold}})) & ~tk1_q & ~tk2_q) != '0);
  assign pr_req = pr_off_q & ~tk1_q & ~tk2_q & {NUM_DIES{ph_open}};
  assign fair_turn = fair_cnt_q == FAIR_W'(FAIR_EVERY - 1);

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      rank_any[r] = 1'b0;
      for (int d = 0; d < NUM_DIES; d++) begin
        rank_any[r] |= pr_req[d] && (die_rank[d] == RANK_W'(r));
      end
    end
    rank_low = RANK_W'(RANKS - 1);
    for (int r = RANKS - 1; r >= 0; r--) begin
      if (rank_any[r]) rank_low = RANK_W'(r);
    end
    for (int d = 0; d < NUM_DIES; d++) begin
      pr_sel[d] = pr_req[d] && (die_rank[d] == rank_low);
    end
  end

  assign stk_turn    = stk_v_q && pr_req[stk_die_q] && !fair_turn;
  assign pr_rank_req = (fair_turn || stk_turn) ? '0 : pr_sel;
  assign pr_fair_req = fair_turn ? pr_req : '0;

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_prog_rank_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pr_rank_req),
      .gnt_o    (pr_rank_gnt),
      .gnt_idx_o(pr_rank_idx),
      .ack_i    (1'b1),
      .lock_i   (1'b0)
  );

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_prog_fair_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pr_fair_req),
      .gnt_o    (pr_fair_gnt),
      .gnt_idx_o(pr_fair_idx),
      .ack_i    (1'b1),
      .lock_i   (1'b0)
  );

  assign ph_load = pr_req != '0;
  assign pr_idx  = fair_turn ? pr_fair_idx : (stk_turn ? stk_die_q : pr_rank_idx);

  // The chosen die's oldest queued program (one-hot, asserted by the encoder).
  localparam int unsigned OH_W = (N_ENT > 1) ? $clog2(N_ENT) : 1;
  logic [OH_W-1:0] ph_ent_bin;

  idn_onehot_to_bin #(
      .N(N_ENT)
  ) u_ph_ent (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(ent_prog_old_i[pr_idx]),
      .bin_o   (ph_ent_bin)
  );

  assign ph_ent_d = EW'(ph_ent_bin);

  // The head is live while its entry is still the die's oldest queued program and allowed
  // to reserve; otherwise it is dropped and chosen again.
  // A copyback's head also needs its read entry allowed to be reserved (or aborted). That
  // flag, looked up among all entries of all dies, is registered (src_ok_q, from the head's
  // registered read entry; src_chk_q: it names the head in force): a copyback head waits
  // one cycle after its load for it. The flag of a read entry stays set until the entry's
  // own copyback is taken (it is queued, eligible and the oldest of its die's program
  // order, each of which only its own take ends), so the flag of the previous cycle is the
  // flag of this one while the head is not taken (asserted at every take).
  logic src_ok_q, src_chk_q, ph_prog_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_ok_q  <= 1'b0;
      src_chk_q <= 1'b0;
    end else begin
      src_ok_q  <= ent_cbr_ok_i[ph_sdie_q][ph_sent_q];
      src_chk_q <= !ph_load;
    end
  end

  assign ph_prog_live = ph_v_q && ent_prog_q_i[ph_die_q][ph_ent_q] &&
                        ent_prog_old_i[ph_die_q][ph_ent_q] && ent_prog_ok_i[ph_die_q][ph_ent_q];
  assign ph_src_ok = !ph_cb_q || (src_chk_q && src_ok_q);
  assign ph_live = ph_prog_live && ph_src_ok;
  // Dropped when its entry is no longer the program offered, or its read entry's flag is
  // known to be clear; it is kept while that flag is not yet known.
  assign ph_stale = ph_v_q && (!ph_prog_live || (ph_cb_q && src_chk_q && !src_ok_q));

  // ---------------------------------------------------------------------------------------
  // Choice of the next reservation
  // ---------------------------------------------------------------------------------------
  logic out_q, wait_q, cur_prog_q, prog_turn_q, cur_cb_q;
  logic [DW-1:0] cur_die_q, cur_sdie_q;
  logic     [EW-1:0] cur_sent_q;
  logic     [EW-1:0] cur_ent_q;
  idn_tag_t          cur_tag_q;
  logic pick_prog, pick_rd, fq_ready, rsp_take;
  logic [NUM_DIES-1:0] rd_gnt;
  logic [      DW-1:0] rd_idx;
  logic rdh_v_q, rdh_live, rd_fit, pq_drop, pq_room, pq_fit, rdh_load;
  logic [DW-1:0] rdh_die_q;
  logic [IDN_SECT_W:0] pq_cnt;

  assign free_slot = !out_q && !wait_q;

  // Read head: the die whose read (or retry) reservation goes next. The head waits while it
  // does not fit; it is dropped when its die no longer asks (its read was aborted or the
  // channel is in reset). The free count only grows between two grants: this unit is the
  // only one that reserves, and it reads the count after the previous grant took effect.
  // Channel share (idn_sched_share): dies with priority are chosen first, a head without it
  // is dropped when a die with priority asks, and it fits only while it leaves NP_KEEP slots
  // free. A die without priority still reserves whenever no die with priority asks and the
  // slots allow it, so no request waits for priority, only behind it.
  logic [NUM_DIES-1:0] rd_req, rd_req_pri;
  // While the reads are held for a program (pg_hold, below), only a retry sequence's request
  // is chosen into the read head, and a head that is no retry's is dropped: the sequence may
  // hold the die whose programs hold the quota the program head waits for.
  logic rdh_pri, rdh_drop, rdh_rt, rd_hold;
  assign rd_req     = rd_valid_i & (pg_hold ? rd_rt_i : '1) & {NUM_DIES{!rdh_v_q}};
  assign rd_req_pri = rd_req & rd_pri_i;

  // Losers first: the round-robin pointer follows the dies served, and with the set of asking
  // dies changing from one choice to the next (the share's priority comes and goes) one die
  // can lose every choice, the pointer always passing it. So a die that asked in the class
  // chosen from and lost is marked until it is chosen, and while a marked die asks in that
  // class the choice is among the marked ones: a marked die is chosen within NUM_DIES of
  // the choices in which it asks in the class chosen from (round-robin over the marked).
  logic [NUM_DIES-1:0] rd_cls, rd_arb_req, rd_lost_q;
  assign rd_cls     = (rd_req_pri != '0) ? rd_req_pri : rd_req;
  assign rd_arb_req = ((rd_cls & rd_lost_q) != '0) ? (rd_cls & rd_lost_q) : rd_cls;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lost_q <= '0;
    end else if (rdh_load) begin
      rd_lost_q <= (rd_lost_q | rd_cls) & ~rd_gnt;
    end
  end

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_arb_req),
      .gnt_o    (rd_gnt),
      .gnt_idx_o(rd_idx),
      .ack_i    (rdh_load),
      .lock_i   (1'b0)
  );

  assign rdh_load = rd_gnt != '0;
  assign rdh_live = rdh_v_q && rd_valid_i[rdh_die_q];
  assign rdh_pri = rd_pri_i[rdh_die_q];
  assign rd_fit = rdh_live && ((IDN_SLOT_W + 1)'(rd_cnt_i[rdh_die_q]) <= buf_free_i) &&
                  (rdh_pri ||
                   ((32'(rd_cnt_i[rdh_die_q]) + NP_KEEP) <= 32'(buf_free_i)));
  assign rdh_drop = rdh_v_q && ((!rdh_pri && ((rd_valid_i & rd_pri_i) != '0)) || rd_hold);

  // A die whose request has no priority and does not fit: its ready read does not wait for
  // it to carry cache.
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      rd_defer_o[d] = rd_valid_i[d] && !rd_pri_i[d] &&
                      ((32'(rd_cnt_i[d]) + NP_KEEP) > 32'(buf_free_i));
    end
  end
  // An aborted program at the head is taken without a reservation: its die cuts it.
  assign pq_drop = ph_live && ent_prog_ab_i[ph_die_q][ph_ent_q];
  assign pq_cnt  = ent_cnt_i[ph_die_q][ph_ent_q];
  // The live head fits the program room (also what the read hold below counts against).
  assign pq_room = ph_live && ((IDN_SLOT_W + 1)'(pq_cnt) <= buf_prog_room_i);
  assign pq_fit  = pq_room && !pq_drop && ((IDN_SLOT_W + 1)'(pq_cnt) <= buf_free_i);

  // Read grants before a program that fits the program room are bounded. A program head
  // whose count is larger than the reads' may never see the free count reach it while
  // reads ask at every free port: each read grant takes the slots it waits for. So the read
  // grants made while the program head (or, with none, an offer) fits the program room and
  // no program is taken are counted (pgo_q); at PG_OVT the reads are held (rd_hold) until a
  // program is taken, the head fits once the slots in use drain (they drain without the
  // port), and the count clears. A retry sequence's reservation is not held (and takes the
  // read head, see above): the sequence holds its die, whose programs may hold the quota
  // the head waits for.
  localparam int unsigned PG_OVT = SCH_RD_OVT;
  localparam int unsigned PGO_W = $clog2(PG_OVT + 1);
  logic [PGO_W-1:0] pgo_q;
  logic pg_pend;

  assign pg_pend = ph_v_q ? pq_room : ((off_room_q & ~tk1_q & ~tk2_q) != '0);
  assign pg_hold = pgo_q == PGO_W'(PG_OVT);
  assign rdh_rt = rd_rt_i[rdh_die_q];
  assign rd_hold = pg_hold && !rdh_rt;

  assign pick_prog = free_slot && pq_fit && (!rd_fit || prog_turn_q || rd_hold);
  assign pick_rd = free_slot && rd_fit && !pick_prog && !rd_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pgo_q <= '0;
    end else if (pick_prog || pq_drop || !pg_pend) begin
      pgo_q <= '0;
    end else if (pick_rd && !rdh_rt && !pg_hold) begin
      pgo_q <= pgo_q + PGO_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ph_v_q    <= 1'b0;
      ph_die_q  <= '0;
      ph_ent_q  <= '0;
      ph_stk_q  <= 1'b0;
      ph_cb_q   <= 1'b0;
      ph_sdie_q <= '0;
      ph_sent_q <= '0;
    end else if (ph_load) begin
      ph_v_q    <= 1'b1;
      ph_die_q  <= pr_idx;
      ph_ent_q  <= ph_ent_d;
      ph_stk_q  <= stk_turn;
      ph_cb_q   <= prog_old_cb_i[pr_idx];
      ph_sdie_q <= DW'(prog_old_sdie_i[pr_idx]);
      ph_sent_q <= prog_old_sent_i[pr_idx];
    end else if (pick_prog || pq_drop || ph_stale) begin
      ph_v_q <= 1'b0;
    end
  end

  // Programs taken, for the fair turn: every FAIR_EVERY-th head is chosen by it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fair_cnt_q <= '0;
    end else if (pick_prog || pq_drop) begin
      fair_cnt_q <= fair_cnt_q + FAIR_W'(1);
    end
  end

  // The die of the last granted program, as the next head's preference (one head only).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stk_v_q   <= 1'b0;
      stk_die_q <= '0;
    end else if (pick_prog) begin
      stk_v_q   <= (32'(pq_cnt) <= SPP) && !ph_stk_q;
      stk_die_q <= ph_die_q;
    end else if (ph_load) begin
      stk_v_q <= 1'b0;
    end
  end

  // The take and done pulses select their die by a compare per die, not by a shift: the
  // synthesis shares shifters whose uses exclude each other (a take needs a free port, a
  // done an outstanding request), and one shared shifter would make the done pulses, which
  // act on the die's entries and block CAM in their own cycle, wait for this cycle's choice
  // across all dies.
  for (genvar d = 0; d < NUM_DIES; d++) begin : g_pulse
    localparam logic [DW-1:0] D = DW'(d);
    assign rd_take_o[d]   = pick_rd && (rdh_die_q == D);
    assign prog_take_o[d] = (pick_prog || pq_drop) && (ph_die_q == D);
    assign rd_done_o[d]   = rsp_take && !cur_prog_q && (cur_die_q == D);
    assign prog_done_o[d] = rsp_take && cur_prog_q && (cur_die_q == D);
    assign cbr_cut_o[d]   = pq_drop && ph_cb_q && (ph_sdie_q == D);
    assign cbr_done_o[d]  = rsp_take && cur_prog_q && cur_cb_q && (cur_sdie_q == D);
  end
  assign prog_take_ent_o = ph_ent_q;
  assign cbr_cut_ent_o   = ph_sent_q;
  assign cbr_done_ent_o  = cur_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdh_v_q   <= 1'b0;
      rdh_die_q <= '0;
    end else if (rdh_load) begin
      rdh_v_q   <= 1'b1;
      rdh_die_q <= rd_idx;
    end else if (pick_rd || (rdh_v_q && !rd_valid_i[rdh_die_q]) || rdh_drop) begin
      rdh_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= 1'b0;
      wait_q      <= 1'b0;
      prog_turn_q <= 1'b0;
    end else begin
      if (pick_rd || pick_prog) begin
        out_q       <= 1'b1;
        prog_turn_q <= pick_rd;
      end else if (res_req_valid_o && res_req_ready_i) begin
        out_q  <= 1'b0;
        wait_q <= 1'b1;
      end
      if (rsp_take) begin
        wait_q <= 1'b0;
      end
    end
  end

  // A program offer fitted while a read held the port (ph_open above): set until the next
  // head is loaded or no die offers.
  assign rd_ovt_d = !ph_v_q && (out_q || wait_q) && !cur_prog_q &&
                    ((off_fit_q & ~tk1_q & ~tk2_q) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ovt_q <= 1'b0;
    end else if (ph_load || (pr_off_q == '0)) begin
      rd_ovt_q <= 1'b0;
    end else if (rd_ovt_d) begin
      rd_ovt_q <= 1'b1;
    end
  end

  // Source of the outstanding request: it steers the response, so it is reset although only
  // used while wait_q is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_prog_q <= 1'b0;
      cur_die_q  <= '0;
      cur_cb_q   <= 1'b0;
      cur_sdie_q <= '0;
      cur_sent_q <= '0;
    end else if (pick_rd || pick_prog) begin
      cur_prog_q <= pick_prog;
      cur_die_q  <= pick_prog ? ph_die_q : rdh_die_q;
      cur_cb_q   <= pick_prog && ph_cb_q;
      cur_sdie_q <= ph_sdie_q;
      cur_sent_q <= ph_sent_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_rd || pick_prog) begin
      cur_ent_q       <= ph_ent_q;
      cur_tag_q       <= ent_tag_i[ph_die_q][ph_ent_q];
      res_req_o.prog  <= pick_prog;
      res_req_o.count <= pick_prog ? pq_cnt : rd_cnt_i[rdh_die_q];
    end
  end

  assign res_req_valid_o = out_q;

  // ---------------------------------------------------------------------------------------
  // Response: done pulse to the die; a program's chain goes on to the fetch queue
  // ---------------------------------------------------------------------------------------
  fq_t fq_in, fq_out;
  logic [$clog2(FETCH_Q+1)-1:0] fq_count;

  assign res_rsp_ready_o = wait_q && (!cur_prog_q || fq_ready);
  assign rsp_take        = res_rsp_valid_i && res_rsp_ready_o;
  assign head_o          = res_rsp_i.head_slot;
  assign prog_done_ent_o = cur_ent_q;
  assign fq_in           = '{tag: cur_tag_q, head: res_rsp_i.head_slot};

  idn_fifo #(
      .T    (fq_t),
      .DEPTH(FETCH_Q)
  ) u_fetch_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_take && cur_prog_q && !cur_cb_q),
      .in_ready_o (fq_ready),
      .in_data_i  (fq_in),
      .out_valid_o(fetch_valid_o),
      .out_ready_i(fetch_ready_i),
      .out_data_o (fq_out),
      .count_o    (fq_count)
  );

  // A copyback's chain is kept for its retries and its later fetch (head RAM).
  assign cb_head_valid_o = rsp_take && cur_prog_q && cur_cb_q;
  assign cb_head_tag_o = cur_tag_q;

  assign fetch_tag_o = fq_out.tag;
  assign fetch_head_o = fq_out.head;

  logic unused;
  assign unused = ^{fq_count, pr_rank_gnt, pr_fair_gnt};

`ifndef SYNTHESIS
  // A program head names its die's oldest queued program when it is taken.
  a_prog_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pick_prog || pq_drop) |-> ph_live && ent_prog_ok_i[ph_die_q][ph_ent_q]);
  a_prog_load_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ph_load |-> !ph_v_q && (stk_turn || $onehot(
      fair_turn ? pr_fair_gnt : pr_rank_gnt
  )));
  // Once a read took the port from a fitting program offer, the next free port opens a head.
  a_ovt_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_ovt_q && !ph_v_q && free_slot && ((pr_off_q & ~tk1_q & ~tk2_q) != '0) |-> ph_load);
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_o && !res_req_ready_i |=> res_req_valid_o && $stable(
      res_req_o
  ));
  // Held reads: no read grant but a retry sequence's, and a fitting head is taken at once.
  a_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_rd |-> !pg_hold || rdh_rt);
  a_hold_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pg_hold && free_slot && pq_fit |-> pick_prog);
  // The read head goes to a marked die whenever one asks in the class chosen from.
  a_rd_lost_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdh_load && ((rd_cls & rd_lost_q) != '0) |-> ((rd_gnt & rd_lost_q) != '0));
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pick_rd && pick_prog));
  a_rsp_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_rsp_valid_i |-> wait_q);
  // The request at the port fits what the buffer manager reported when it was chosen, and
  // the free count has not shrunk since: it is granted at once.
  a_req_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_req_valid_o |-> ((IDN_SLOT_W + 1)'(res_req_o.count) <= buf_free_i));
  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      {fetch_tag_o, fetch_head_o}
  ));
  // The registered flag of a copyback head's read entry is the live one when it is taken.
  a_cb_head_src_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pick_prog || pq_drop) && ph_cb_q |-> ent_cbr_ok_i[ph_sdie_q][ph_sent_q]);
  // A copyback head taken names its own read entry: the entry on the source die has the tag
  // of the head's program entry.
  a_cb_head_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pick_prog || pq_drop) && ph_cb_q |->
      (ent_tag_i[ph_sdie_q][ph_sent_q] == ent_tag_i[ph_die_q][ph_ent_q]));
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      rd_take_o
  ) && $onehot0(
      prog_take_o
  ) && !(pick_prog && pq_drop));
`endif

endmodule

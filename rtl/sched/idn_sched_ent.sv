// idn_sched_ent: entry array of one die engine of the die scheduler.
// Function: the die's entries (DIE_Q_DEPTH queued plus SCH_INFL in flight) with their block
//   CAM and order matrices (idn_sched_cam). It registers the command presented for the die
//   and inserts it in the next cycle, and updates every entry from the cycle's pulses in
//   order of precedence: channel events and resets, program data, reservation takes and
//   responses, copyback turns, outcome and fetch take, builder takes, issue and cancel,
//   aborts, CUT taken and the insert. Each entry has its own update, selected by one-hot
//   compares of the entry indices the pulses carry. Also the first entry to report its CUT
//   and the queue credits owed (accepted operations, CUTs taken).
// Latency: a command presented in cycle n is inserted in n+1 and its entry and matrices are
//   visible in n+2; every other pulse acts on the entries it names in its own cycle (the
//   die engine registers its take pulses one cycle before they reach this unit).
// Handshakes: cut_valid_o/cut_ready_i a request taken in the cycle it is granted; credit_o
//   one pulse per freed queue entry; all other inputs are pulses.
module idn_sched_ent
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
    // Command insert: registered here, inserted in the next cycle
    input logic ins_valid_i,
    input idn_cmd_t ins_cmd_i,
    input logic ins_cb_i,  // an entry of a copyback (kind COPYBACK: its read entry)
    input logic ins_cbp_i,  // ... its program entry (kind program)
    input logic ins_ab_i,  // its tag was aborted since its acceptance, this cycle included
    input logic [EW-1:0] ins_sent_i,  // a copyback program entry: its read entry's index
    input logic ins_cbsd_i,  // a copyback read entry whose program entry is on the same die
    output logic [EW-1:0] ins_idx_o,  // entry the registered command takes this cycle
    // Entries, and their classification by the selection (valid, read, program or erase)
    output sch_ent_t [N_ENT-1:0] ent_o,
    input logic [N_ENT-1:0] v_vec_i,
    input logic [N_ENT-1:0] rd_vec_i,
    input logic [N_ENT-1:0] pe_vec_i,
    // Matrices: dep[i][j] i waits for j; reach[i][j] its closure; before[i][j] j arrived
    // before i; mrg[i][j] a two-plane pair
    output logic [N_ENT-1:0][N_ENT-1:0] dep_o,
    output logic [N_ENT-1:0][N_ENT-1:0] reach_o,
    output logic [N_ENT-1:0][N_ENT-1:0] before_o,
    output logic [N_ENT-1:0][N_ENT-1:0] mrg_o,
    // Channel events of the die, channel-wide reset events, the die state
    input logic ev_valid_i,
    input idn_op_ev_t ev_i,
    input logic chan_tmo_i,
    input logic chan_rst_done_i,
    input sch_dst_t dst_i,
    input logic ev_act_i,  // a SUSPENDED or RESUMED names the die's active operation
    output logic [N_ENT-1:0] ev_match_o,  // entries named by the event's tags
    // Takes of the previous cycle acting now (the die engine's records)
    input logic pt_i,  // program taken at its turn
    input logic [EW-1:0] pt_ent_i,
    input logic pt_drop_i,  // ... aborted: cut, nothing reserved
    input logic res_rd_take_i,  // read reservation taken
    input logic [EW-1:0] res_e0_i,
    input logic [EW-1:0] res_e1_i,
    input logic res_pair_i,
    input logic cand_tk_i,  // candidate taken by the builder (not cancelled)
    input sch_cand_t pres_c_i,  // the candidate taken last
    input logic issued_i,  // ... accepted by the channel
    input logic cancel_i,  // ... its build dropped
    input logic cbr_cut_i,  // a copyback read entry cut at its copyback's turn
    input logic [EW-1:0] cbr_cut_ent_i,
    input logic cbf_tk_i,  // a copyback fetch offer taken
    input logic [EW-1:0] cbf_tk_ent_i,
    // Reservation responses (with their chain head)
    input logic res_rd_done_i,
    input logic prog_done_i,
    input logic [EW-1:0] prog_done_ent_i,
    input logic cbr_done_i,
    input logic [EW-1:0] cbr_done_ent_i,
    input idn_slot_t res_head_i,
    // Program data in the buffer (DMA pulse, all dies)
    input logic prog_ready_valid_i,
    input idn_tag_t prog_ready_tag_i,
    input logic prog_ready_err_i,
    // Copyback outcome (registered, all dies)
    input logic cb_valid_i,
    input idn_cb_done_t cb_i,
    output logic cb_hit_o,  // the outcome found a program entry of the die in CB_WAIT
    // Abort by tag (all dies)
    input logic abort_valid_i,
    input idn_tag_t abort_tag_i,
    output logic [N_ENT-1:0] ab_hit_o,  // entries of the aborted tag
    // CUT events and queue credits
    output logic cut_valid_o,
    input logic cut_ready_i,
    output sch_cut_t cut_o,
    output logic credit_o,
    // Channels in reset (levels; for the copyback wait check of the assertions)
    input logic [CFG.NUM_CH-1:0] ch_rst_i
);

  localparam int unsigned CRED_W = $clog2(N_ENT + 1);
  // Widths an entry needs in this configuration (see sch_ent_fit), for the assertions.
  localparam int unsigned FIT_TAG_W = $clog2(CFG.NUM_TAGS);
  localparam int unsigned FIT_CNT_W = $clog2(CFG.PLANES * idn_spp(CFG) + 1);

  sch_ent_t [N_ENT-1:0] ent_q, ent_d;
  logic [N_ENT-1:0] freed, ev_match, ab_hit;
  logic [EW-1:0] ins_idx;
  logic [IDN_SECT_W:0] ins_cnt;
  logic [CRED_W-1:0] owed_q, owed_d, cred_add;
  logic pres_norm;  // the operation taken last is of queue entries

  assign pres_norm = pres_c_i.ck == CK_NORMAL;
  assign ins_idx_o = ins_idx;

  // ---------------------------------------------------------------------------------------
  // Insert and block CAM
  // ---------------------------------------------------------------------------------------
  // Insert register: the command presented in cycle n is compared and written in n+1, so
  // the block CAM compares start from this register (the load is a multiplexer of the
  // front end's command with the scheduler's copyback register, shared by all dies). The
  // command fields are datapath (enable); the flags select the entry written, so reset.
  logic iq_v_q, iq_cb_q, iq_cbp_q, iq_ab_q, iq_cbsd_q;
  logic     [EW-1:0] iq_sent_q;
  idn_cmd_t          iq_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_v_q    <= 1'b0;
      iq_cb_q   <= 1'b0;
      iq_cbp_q  <= 1'b0;
      iq_ab_q   <= 1'b0;
      iq_cbsd_q <= 1'b0;
      iq_sent_q <= '0;
    end else begin
      iq_v_q <= ins_valid_i;
      if (ins_valid_i) begin
        iq_cb_q   <= ins_cb_i;
        iq_cbp_q  <= ins_cbp_i;
        iq_ab_q   <= ins_ab_i;
        iq_cbsd_q <= ins_cbsd_i;
        iq_sent_q <= ins_sent_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_valid_i) begin
      iq_cmd_q <= ins_cmd_i;
    end
  end

  idn_sched_cam #(
      .CFG(CFG)
  ) u_cam (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ins_valid_i(iq_v_q),
      .ins_cmd_i  (iq_cmd_q),
      .ins_cbp_i  (iq_cbp_q),
      .ins_idx_o  (ins_idx),
      .ins_cnt_o  (ins_cnt),
      .ent_i      (ent_q),
      .freed_i    (freed),
      .dep_o      (dep_o),
      .reach_o    (reach_o),
      .before_o   (before_o),
      .mrg_o      (mrg_o)
  );

  // Entries of an aborted tag (the die engine drops its offers that name one).
  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      ab_hit[i] = abort_valid_i && (ent_q[i].tag == abort_tag_i);
    end
  end

  // Copyback outcome: the program entry of the tag in CB_WAIT (at most one in all dies).
  logic [N_ENT-1:0] cb_hit;

  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      cb_hit[i] = cb_valid_i && ent_q[i].cb && (ent_q[i].kind == IDN_NOP_PROGRAM) &&
                  (ent_q[i].st == ES_CB_WAIT) && (ent_q[i].tag == cb_i.tag);
    end
  end

  assign cb_hit_o = cb_hit != '0;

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
  // Entry updates, in order of precedence within a cycle. Each entry has its own update,
  // selected by one-hot compares of the entry indices the pulses carry (no variable-indexed
  // writes into the entry array).
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      ev_match[i] = v_vec_i[i] && ((ent_q[i].tag == ev_i.tag[0]) || (ent_q[i].tag == ev_i.tag[1]));
    end
  end

  // Queue credits returned this cycle: the entries the channel accepted (a merged
  // operation's second entry only when merged, else it is the first) and a CUT taken.
  always_comb begin
    cred_add = '0;
    if (issued_i && pres_norm) begin
      cred_add += CRED_W'(!ent_q[pres_c_i.ent0].credited);
      cred_add += CRED_W'(pres_c_i.merged && !ent_q[pres_c_i.ent1].credited);
    end
    if (cut_valid_o && cut_ready_i) begin
      cred_add += CRED_W'(!ent_q[cut_idx].credited);
    end
  end

  // One-hot selects of the entry indices carried by the pulses.
  logic [N_ENT-1:0] pt_hit, pd_hit, rr_hit, rp_hit, rd_hit, ct_hit, is_hit, is_cred;
  logic [N_ENT-1:0] cut_hit, ins_hit, cbc_hit, cbd_hit, cbt_hit;

  for (genvar i = 0; i < N_ENT; i++) begin : g_hit
    localparam logic [EW-1:0] I = EW'(i);
    assign pt_hit[i] = pt_i && (pt_ent_i == I);
    assign pd_hit[i] = prog_done_i && (prog_done_ent_i == I);
    assign rr_hit[i] = res_rd_take_i && (res_e0_i == I);
    assign rp_hit[i] = res_rd_take_i && res_pair_i && (res_e1_i == I);
    assign rd_hit[i] = res_rd_done_i && ((res_e0_i == I) || (res_pair_i && (res_e1_i == I)));
    assign ct_hit[i] = cand_tk_i && pres_norm && ((pres_c_i.ent0 == I) || (pres_c_i.ent1 == I));
    assign is_hit[i] = issued_i && pres_norm && ((pres_c_i.ent0 == I) || (pres_c_i.ent1 == I));
    assign is_cred[i] = issued_i && pres_norm && !ent_q[i].credited &&
                        ((pres_c_i.ent0 == I) || (pres_c_i.merged && (pres_c_i.ent1 == I)));
    assign cut_hit[i] = cut_valid_o && cut_ready_i && (cut_idx == I);
    assign ins_hit[i] = iq_v_q && (ins_idx == I);
    assign cbc_hit[i] = cbr_cut_i && (cbr_cut_ent_i == I);
    assign cbd_hit[i] = cbr_done_i && (cbr_done_ent_i == I);
    assign cbt_hit[i] = cbf_tk_i && (cbf_tk_ent_i == I);
  end

  // The entry a new command takes.
  sch_ent_t ins_ent;

  always_comb begin
    ins_ent = '0;
    ins_ent.st = ES_QUEUED;
    ins_ent.tag = iq_cmd_q.tag;
    ins_ent.kind = (iq_cmd_q.kind == IDN_NOP_COPYBACK) ? IDN_NOP_READ : iq_cmd_q.kind;
    ins_ent.raw = iq_cmd_q.raw;
    ins_ent.plane_mask = iq_cmd_q.plane_mask;
    ins_ent.block = iq_cmd_q.block;
    ins_ent.page = iq_cmd_q.page;
    ins_ent.t = iq_cmd_q.t;
    ins_ent.cnt = ins_cnt;
    ins_ent.cb = iq_cb_q;
    ins_ent.sdie = iq_cb_q ? iq_cmd_q.die : '0;
    ins_ent.sent = iq_cb_q ? iq_sent_q : '0;
    ins_ent.cbsd = iq_cb_q && iq_cbsd_q;
    // An abort of the tag from the command's acceptance up to its insert applies to the
    // command inserted (it was accepted by the front end up to the abort's cycle; the
    // recovery engine and the DMA apply it too): the new entry is marked, as the entries
    // already queued are. The register carries the aborts before the insert cycle (for a
    // copyback's program entry, inserted two cycles after its acceptance, those of both
    // cycles); the insert cycle's own abort is compared here.
    ins_ent.abrt = iq_ab_q || (abort_valid_i && (abort_tag_i == iq_cmd_q.tag));
  end

  // Per entry, the fields that change are worked on as separate variables and written back
  // once; the other fields change only with a new command.
  always_comb begin
    ent_d = ent_q;
    for (int i = 0; i < N_ENT; i++) begin
      sch_est_e st;
      logic intr, dd, credited, abrt, paired, cbf, cbok;
      logic      [EW-1:0] pair;
      idn_slot_t          head;
      logic               taken_now;  // a take of last cycle (reservation, builder) acts now
      st        = ent_q[i].st;
      intr      = ent_q[i].intr;
      dd        = ent_q[i].data_done;
      credited  = ent_q[i].credited;
      abrt      = ent_q[i].abrt;
      paired    = ent_q[i].paired;
      pair      = ent_q[i].pair;
      head      = ent_q[i].head;
      cbf       = ent_q[i].cbf;
      cbok      = ent_q[i].cbok;
      taken_now = 1'b0;
      // Channel events.
      if (ev_valid_i && ev_match[i] && ((ent_q[i].st == ES_ISSUED) || (ent_q[i].st == ES_SUSP)))
      begin
        case (ev_i.ev)
          // Only the entry's own operation ends it: a SUSPEND or RESUME that times out
          // carries the tags of the suspended operation, which the channel reset then cuts.
          IDN_EV_OP_DONE, IDN_EV_TIMEOUT: begin
            if (ev_i.kind == ent_q[i].kind) st = ES_FREE;
          end
          IDN_EV_DATA_DONE: begin
            if (ev_i.kind == ent_q[i].kind) dd = 1'b1;
          end
          IDN_EV_SUSPENDED: begin
            if ((dst_i.susp == SS_SUSPENDING) && ev_act_i) st = ES_SUSP;
          end
          IDN_EV_RESUMED: begin
            if ((dst_i.susp == SS_RESUMING) && ev_act_i) st = ES_ISSUED;
          end
          default: ;
        endcase
      end
      // A timeout on the channel: everything issued on the die is interrupted by the reset
      // that follows. Operations accepted from this cycle on run after the reset.
      if (chan_tmo_i && ((st == ES_ISSUED) || (st == ES_SUSP))) begin
        intr = 1'b1;
      end
      // Reset done: destroyed programs and erases report CUT; reads and other operations run
      // again (a read whose data was all out is complete).
      if (chan_rst_done_i) begin
        if (intr && ((st == ES_ISSUED) || (st == ES_SUSP))) begin
          if (pe_vec_i[i]) begin
            st = ES_CUT;
          end else if (rd_vec_i[i] && dd) begin
            st = ES_FREE;
          end else begin
            st = rd_vec_i[i] ? ES_READY : ES_QUEUED;
          end
        end
        intr = 1'b0;
        dd   = 1'b0;
      end
      // Program data encoded in the buffer; a failed or aborted fetch removes the entry (its
      // CUT event is reported and its credit returned when the CUT is taken).
      if (prog_ready_valid_i && (ent_q[i].st == ES_FETCH) && (ent_q[i].tag == prog_ready_tag_i))
      begin
        st = prog_ready_err_i ? ES_CUT : ES_READY;
      end
      // Reservations.
      // A program taken at its turn in program order: reserved, or cut when it was aborted
      // in the take cycle (the reservation unit then reserved nothing).
      if (pt_hit[i]) begin
        st        = pt_drop_i ? ES_CUT : ES_RESV;
        taken_now = 1'b1;
      end
      // A program's chain: its fetch follows; a copyback's program entry waits in CB_WAIT for
      // its read's outcome, its read entry (on the source die) is ready on the same chain.
      if (pd_hit[i]) begin
        st   = ent_q[i].cb ? ES_CB_WAIT : ES_FETCH;
        head = res_head_i;
      end
      if (cbd_hit[i]) begin
        st   = ES_READY;
        head = res_head_i;
      end
      if (cbc_hit[i]) begin
        st = ES_CUT;
      end
      // Copyback outcome: the fetch (re-encode, or discard when the read failed) is pending;
      // its take clears the flag.
      if (cb_hit[i]) begin
        st   = ES_FETCH;
        cbf  = 1'b1;
        cbok = cb_i.ok;
      end
      if (cbt_hit[i]) begin
        cbf = 1'b0;
      end
      if (rr_hit[i]) begin
        st        = ES_RESV;
        paired    = res_pair_i;
        pair      = res_e1_i;
        taken_now = 1'b1;
      end
      if (rp_hit[i]) begin
        st        = ES_RESV;
        paired    = 1'b1;
        pair      = res_e0_i;
        taken_now = 1'b1;
      end
      if (rd_hit[i]) begin
        st   = ES_READY;
        head = res_head_i;
      end
      // Candidate taken by the builder, then accepted by the channel, or dropped by the
      // builder on a channel timeout (offered again after the reset).
      if (cancel_i && pres_norm && (ent_q[i].st == ES_PRES)) begin
        st = (rd_vec_i[i] || (ent_q[i].kind == IDN_NOP_PROGRAM)) ? ES_READY : ES_QUEUED;
      end
      if (ct_hit[i]) begin
        st        = ES_PRES;
        taken_now = 1'b1;
      end
      if (is_hit[i]) begin
        st = ES_ISSUED;
      end
      if (is_cred[i]) begin
        credited = 1'b1;
      end
      // Abort: an entry that holds no slots is removed (a cache follower always holds its
      // slots); any other is left running to the channel and codec. A queued program is cut
      // when its turn in program order comes, so the order FIFO never holds a stale element
      // and its NUM_TAGS entries always suffice. Any other queued entry is marked in the
      // abort cycle and cut in the next one unless a take of the abort cycle acts on it then
      // (the take is not known in its own cycle); the selection offers no marked entry, so
      // no later take can name it.
      // A copyback's read entry is cut with its program entry, at the copyback's turn.
      if (ent_q[i].abrt && (ent_q[i].st == ES_QUEUED) && (ent_q[i].kind != IDN_NOP_PROGRAM) &&
          !ent_q[i].cb && !taken_now) begin
        st = ES_CUT;
      end
      if (ab_hit[i] && (ent_q[i].st == ES_QUEUED) && !taken_now) begin
        abrt = 1'b1;
      end
      // CUT reported.
      if (cut_hit[i]) begin
        st = ES_FREE;
      end
      // New command, else the changed fields.
      if (ins_hit[i]) begin
        ent_d[i] = ins_ent;
      end else begin
        ent_d[i].st        = st;
        ent_d[i].intr      = intr;
        ent_d[i].data_done = dd;
        ent_d[i].credited  = credited;
        ent_d[i].abrt      = abrt;
        ent_d[i].paired    = paired;
        ent_d[i].pair      = pair;
        ent_d[i].head      = head;
        ent_d[i].cbf       = cbf;
        ent_d[i].cbok      = cbok;
      end
    end
  end

  // Entries that leave this cycle (a new command only takes an entry that was free).
  always_comb begin
    for (int i = 0; i < N_ENT; i++) begin
      freed[i] = v_vec_i[i] && (ent_d[i].st == ES_FREE);
    end
  end

  // Queue credits owed to the front end, returned one per cycle.
  always_comb begin
    owed_d = owed_q + cred_add - CRED_W'(credit_o);
  end

  assign credit_o = owed_q != '0;

  // Entries are stored at the widths of the configuration (sch_ent_fit). Compares against
  // full-width tags (aborts, events, program data) still see the zero upper bits, so a tag
  // outside the configuration never matches an entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_q  <= '0;
      owed_q <= '0;
    end else begin
      for (int i = 0; i < N_ENT; i++) begin
        ent_q[i] <= sch_ent_fit(CFG, ent_d[i]);
      end
      owed_q <= owed_d;
    end
  end

  // Of the event, the die state and the candidate taken, the fields the updates use are
  // read above; the others serve the die engine's other parts. The channels' reset levels
  // serve the assertions only (copyback wait check).
  logic unused_in;
  assign unused_in  = ^{ev_i, dst_i, pres_c_i, ch_rst_i};

  assign ent_o      = ent_q;
  assign ev_match_o = ev_match;
  assign ab_hit_o   = ab_hit;

`ifndef SYNTHESIS
  // What an entry stores fits the widths of the configuration (sch_ent_fit drops nothing).
  a_fit_ins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iq_v_q |-> (32'(iq_cmd_q.tag) < (1 << FIT_TAG_W)) &&
               (!((iq_cmd_q.kind == IDN_NOP_READ) || (iq_cmd_q.kind == IDN_NOP_PROGRAM)) ||
                     (32'(ins_cnt) < (1 << FIT_CNT_W))));
  a_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(owed_q) <= N_ENT);
  a_cut_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_ready_i |-> cut_valid_o);
  a_credit_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_o |-> (owed_q != '0));
  // Copyback: its program entry enters CB_WAIT only from its copyback's grant, every outcome
  // finds it there, the copyback's read entry is cut or made ready only while queued, the
  // pending fetch is taken only when offered, and the DMA answers only a fetch sent.
  for (genvar i = 0; i < N_ENT; i++) begin : g_sva_cb
    a_cb_wait_from_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ent_q[i].st != ES_CB_WAIT) && (ent_d[i].st == ES_CB_WAIT) |->
        pd_hit[i] && ent_q[i].cb && (ent_q[i].st == ES_RESV));
    a_cbr_turn :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cbc_hit[i] || cbd_hit[i] |->
        ent_q[i].cb && (ent_q[i].kind == IDN_NOP_READ) && (ent_q[i].st == ES_QUEUED));
    a_cbr_cut_aborted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cbc_hit[i] |-> ent_q[i].abrt);
    a_cb_ready_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      prog_ready_valid_i && (ent_q[i].st == ES_FETCH) && (ent_q[i].tag == prog_ready_tag_i) |->
        !ent_q[i].cbf);
  end
  a_cbf_taken_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cbf_tk_i |-> ent_q[cbf_tk_ent_i].cbf && (ent_q[cbf_tk_ent_i].st == ES_FETCH));
  a_cb_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cb_hit));
  // Liveness: every entry in use is issued, cut or freed within LIVE_BOUND cycles while its
  // channel is not in reset (an entry waits for reservations, fetches, its dependencies,
  // its die and its channel; a suspended operation waits to be resumed). Verilator does
  // not check [->N] or within: one counter per entry and a plain assertion.
  for (genvar i = 0; i < N_ENT; i++) begin : g_live
    int unsigned wait_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= 0;
      end else if ((ent_q[i].st == ES_FREE) || (ent_q[i].st == ES_ISSUED) ||
                   (ent_q[i].st == ES_CUT) || dst_i.in_reset) begin
        wait_q <= 0;
      end else if (ent_q[i].st == ES_CB_WAIT) begin
        // Not counted while the program entry waits for its read's outcome.
        wait_q <= wait_q;
      end else begin
        wait_q <= wait_q + 1;
      end
    end
    a_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < LIVE_BOUND)
    else
      $error(
          "idn_sched_ent: entry %0d (tag %0d, state %0d) waited %0d cycles",
          i,
          ent_q[i].tag,
          ent_q[i].st,
          wait_q
      );
    // A copyback's program entry leaves CB_WAIT within CB_BOUND cycles while its source
    // channel is not in reset (it waits for the read, its retries and the outcome).
    if (CB_BOUND != 0) begin : g_cb_live
      int unsigned cbw_q;
      logic        src_rst;
      assign src_rst = ch_rst_i[32'(ent_q[i].sdie)/CFG.DIES_PER_CH];
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cbw_q <= 0;
        end else if ((ent_q[i].st != ES_CB_WAIT) || src_rst) begin
          cbw_q <= 0;
        end else begin
          cbw_q <= cbw_q + 1;
        end
      end
      a_cb_live :
      assert property (@(posedge clk_i) disable iff (!rst_ni) cbw_q < CB_BOUND)
      else
        $error(
            "idn_sched_ent: copyback program entry %0d (tag %0d) waited %0d cycles in CB_WAIT",
            i,
            ent_q[i].tag,
            cbw_q
        );
    end
  end
`endif

endmodule

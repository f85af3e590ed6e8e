// idn_fe_cred: per-die command credits of the dispatch and the copyback credit hold.
// Function: one counter per die queue (DIE_Q_DEPTH after reset, one credit back per
//   cmd_credit_i pulse). An issue takes one credit of its die, a copyback one of its source
//   and one of its destination die in the same cycle (two of one die when they are one die),
//   an aside parity program one of its die. The credit hold register (ring, source die,
//   destination die) is recorded by a copyback that found a credit missing while it was
//   empty, and cleared when its ring's head is consumed, when its ring is disabled, or at
//   reset. The holder may take any credit; every other command only credits beyond those
//   the holder needs. The holder's ring may hold max(W, 1) times in a row; then a bar owes
//   each other ring waiting for a held die max(W_r, 1) dispatches less those it took in the
//   round, and holds the ring off until they are served (bounded). A ring that took
//   max(W_r, 1) in the round is held off the held dies until it ends. Outputs: cred_ok_o,
//   wake_o (waiting rings), rel_ok_o (parity programs; none in the cycle after a copyback).
// Latency: per-die flags registered from the next credit count; after a change of the hold
//   the flags of non-holders are low for one cycle; cred_ok_o registered at sample_i; the
//   bar ends one cycle after its condition.
// Handshakes: takes only against the flags (asserted); returns never above the credits
//   outstanding (asserted).
module idn_fe_cred #(
    parameter  idn_pkg::idn_cfg_t CFG   = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       NSQ   = CFG.NUM_SQ,
    localparam int unsigned       NDIES = idn_pkg::idn_num_dies(CFG),
    localparam int unsigned       DIE_W = (NDIES > 1) ? $clog2(NDIES) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Ring enables (SQ size not zero) and dispatch weights (SQ_WEIGHT)
    input  logic [  NSQ-1:0]            ring_en_i,
    input  logic [  NSQ-1:0][      7:0] weight_i,
    // Checked command: its ring, dies and kind; sampled for cred_ok_o, issued, or recorded
    // in the hold when it is a copyback that waits (taken only while the hold is empty)
    input  logic [      1:0]            cmd_ring_i,
    input  logic [DIE_W-1:0]            cmd_src_i,
    input  logic [DIE_W-1:0]            cmd_dst_i,
    input  logic                        cmd_cb_i,
    input  logic                        cmd_same_i,   // a copyback of one die
    input  logic                        sample_i,
    output logic                        cred_ok_o,
    input  logic                        iss_i,
    input  logic                        rec_i,
    // Rings waiting for a credit: the command they wait with
    input  logic [  NSQ-1:0]            blk_cb_i,
    input  logic [  NSQ-1:0]            blk_same_i,
    input  logic [  NSQ-1:0][DIE_W-1:0] blk_src_i,
    input  logic [  NSQ-1:0][DIE_W-1:0] blk_dst_i,
    output logic [  NSQ-1:0]            wake_o,
    // Aside parity program leaving its slot (one credit of its die)
    output logic [NDIES-1:0]            rel_ok_o,
    input  logic                        rel_i,
    input  logic [DIE_W-1:0]            rel_die_i,
    // Consumption of a ring's head (clears the hold of that ring)
    input  logic                        pop_i,
    input  logic [      1:0]            pop_ring_i,
    // Credit returns of the die scheduler, one per die and cycle
    input  logic [NDIES-1:0]            cmd_credit_i
);

  localparam int unsigned MAX = CFG.DIE_Q_DEPTH;
  localparam int unsigned CNT_W = $clog2(MAX + 1);
  localparam int unsigned SUM_W = CNT_W + 2;
  localparam int unsigned NEED_W = 2;  // credits the holder needs of one die, 0..2

  // A copyback takes two credits of one die.
  if (MAX < 2) begin : g_check_depth
    $fatal(1, "idn_fe_cred: die queues of fewer than two entries");
  end
  if (NSQ > 4) begin : g_check_rings
    $fatal(1, "idn_fe_cred: ring index of two bits");
  end

  logic [NDIES-1:0][ CNT_W-1:0] avail_q;
  logic [NDIES-1:0][ SUM_W-1:0] avail_next;
  logic [NDIES-1:0][       1:0] take;
  logic [NDIES-1:0][NEED_W-1:0] need;
  logic [NDIES-1:0]             a1_q;  // at least one credit
  logic [NDIES-1:0]             a2_q;  // at least two
  logic [NDIES-1:0]             f1_q;  // one beyond the holder's need
  logic [NDIES-1:0]             f2_q;  // two beyond it
  logic [NDIES-1:0]             f1;
  logic [NDIES-1:0]             f2;
  logic                         hold_q;
  logic [      1:0]             hring_q;
  logic [DIE_W-1:0]             hsrc_q;
  logic [DIE_W-1:0]             hdst_q;
  logic                         hold_set;
  logic                         hold_clr;
  logic                         hold_chg_q;  // the hold changed in the last cycle
  logic                         cb_iss_q;  // a copyback was issued in the last cycle
  logic                         hold_rel;  // the hold clears by its ring's consumption
  logic                         h_free;  // the last holder's copyback issued without the hold
  logic                         h_turn;  // a dispatch of the holder's turn
  // Bar after a release: ring bring_q records no hold while it stands.
  localparam int unsigned WSUM_W = 10;  // sum of up to four weights of 1..255
  localparam int unsigned BCNT_W = WSUM_W + 1;
  logic                   bar_q;
  logic [       1:0]      bring_q;
  logic [ DIE_W-1:0]      bsrc_q;  // the dies the released hold held
  logic [ DIE_W-1:0]      bdst_q;
  logic [   NSQ-1:0][7:0] pcnt_q;  // dispatches still owed to the ring in the bar
  logic [   NSQ-1:0]      pend;  // rings owed a dispatch before ring bring_q records
  logic [   NSQ-1:0]      touch;  // the ring's waiting command needs a credit of a barred die
  logic [   NSQ-1:0]      bar_blk;  // the ring is held off the barred dies (owed to others)
  logic                   bar_blk_cmd;  // the checked command likewise
  logic                   resv;  // a ring owed a dispatch waits for a barred die
  logic [       7:0]      hcnt_q;  // holds its ring released in a row (ring lring_q)
  logic [       1:0]      lring_q;
  logic                   lrel_q;
  logic [       7:0]      hcnt_next;
  logic                   bar_go;  // this release starts a bar
  logic [BCNT_W-1:0]      bcnt_q;  // credits of those dies other commands took since
  logic [WSUM_W-1:0]      btgt_q;  // the other rings' weights, max(W, 1) each, summed
  logic [WSUM_W-1:0]      btgt;
  logic [   NSQ-1:0]      wt_q;  // the ring's head has waited for a credit
  // Takes in the round: per ring its dispatches to the held dies in the round of another
  // ring's hold, since the round began (the last bar end or a hold of other dies).
  localparam int unsigned TCNT_W = 8;  // at most max(W, 1) <= 255 (the hold-off below)
  logic [NSQ-1:0][TCNT_W-1:0] tcnt_q;
  logic [NSQ-1:0]             tk_q;  // the ring took a held die's credit in the last cycle
  logic [NSQ-1:0]             tk;
  logic [NSQ-1:0]             texh_q;  // its count has reached max(W, 1)
  logic [NSQ-1:0][       7:0] towe_q;  // max(W, 1) less the count: owed at a bar start
  logic [NSQ-1:0]             hoff_q;  // held off the held dies (waiting command)
  logic [NSQ-1:0]             hoff;
  logic [NSQ-1:0]             blk_off;  // not woken for a credit (bar or hold-off)
  logic                       hoff_cmd;  // the checked command is held off the held dies
  logic                       tctx_new;  // a hold recorded by another ring or of other dies
  logic                       hact;  // a round of the holder's ring is in progress
  logic                       bar_clr;  // the bar's end condition holds in this cycle

  function automatic logic [7:0] wmax(logic [7:0] w);
    return (w == '0) ? 8'd1 : w;
  endfunction
  logic [NSQ-1:0] pend_set;
  logic [    2:0] bar_take;
  logic           bar_end;
  logic           barred_rec;  // the checked command's ring is barred

  // ---------------------------------------------------------------------------------------
  // Credits taken per die in this cycle (an issue and a release never share a cycle)
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned d = 0; d < NDIES; d++) begin
      take[d] = 2'(iss_i && (cmd_src_i == DIE_W'(d))) +
          2'(iss_i && cmd_cb_i && (cmd_dst_i == DIE_W'(d))) + 2'(rel_i && (rel_die_i == DIE_W'(d)));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counters and flags. The holder's need comes from the registered hold, so it lags a
  // change of the hold by one cycle; hold_chg_q masks f1/f2 in that cycle.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned d = 0; d < NDIES; d++) begin
      need[d] = NEED_W'(hold_q && (hsrc_q == DIE_W'(d))) + NEED_W'(hold_q && (hdst_q == DIE_W'(d)));
      // avail_q + return <= MAX and takes only against the flags: in 0..MAX.
      avail_next[d] = SUM_W'(avail_q[d]) + SUM_W'(cmd_credit_i[d]) - SUM_W'(take[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 0; d < NDIES; d++) begin
        avail_q[d] <= CNT_W'(MAX);
      end
      a1_q <= '1;
      a2_q <= '1;
      f1_q <= '1;
      f2_q <= '1;
    end else begin
      for (int unsigned d = 0; d < NDIES; d++) begin
        avail_q[d] <= CNT_W'(avail_next[d]);
        a1_q[d]    <= (avail_next[d] >= SUM_W'(1));
        a2_q[d]    <= (avail_next[d] >= SUM_W'(2));
        f1_q[d]    <= (avail_next[d] >= SUM_W'(1) + SUM_W'(need[d]));
        f2_q[d]    <= (avail_next[d] >= SUM_W'(2) + SUM_W'(need[d]));
      end
    end
  end

  assign f1 = f1_q & ~{NDIES{hold_chg_q}};
  assign f2 = f2_q & ~{NDIES{hold_chg_q}};

  // ---------------------------------------------------------------------------------------
  // The credits a command needs: one of its die; a copyback one of its source and one of its
  // destination die, or two of the die when they are one.
  // ---------------------------------------------------------------------------------------
  function automatic logic need_met(
      logic cb, logic same, logic holder, logic [DIE_W-1:0] src, logic [DIE_W-1:0] dst,
      logic [NDIES-1:0] c1, logic [NDIES-1:0] c2, logic [NDIES-1:0] n1, logic [NDIES-1:0] n2);
    if (!cb) begin
      return n1[src];
    end else if (holder) begin
      return same ? c2[src] : (c1[src] && c1[dst]);
    end
    return same ? n2[src] : (n1[src] && n1[dst]);
  endfunction

  // A copyback that waits while another one holds wakes also when the hold is empty, so
  // that it can record it; not on a disabled ring, which does not record (its copyback
  // would otherwise be selected again at once, and keep the grant from the other rings),
  // and not on the barred ring, for the same reason, until the bar ends. A ring held off
  // the barred dies (below) is not woken for them.
  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      wake_o[r] = need_met(
        blk_cb_i[r],
        blk_same_i[r],
        hold_q && (hring_q == 2'(r)),
        blk_src_i[r],
        blk_dst_i[r],
        a1_q,
        a2_q,
        f1,
        f2
      ) && !blk_off[r] ||
          (blk_cb_i[r] && !hold_q && ring_en_i[r] && !blk_off[r] && !(bar_q && (bring_q == 2'(r))));
    end
  end

  // Sampled in the cycle before the action. No credit is taken in between (takes happen
  // only in an action or while the dispatch is idle), so the decision can only be late by
  // the returns of one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cred_ok_o <= 1'b0;
      cb_iss_q  <= 1'b0;
    end else begin
      cb_iss_q <= iss_i && cmd_cb_i;
      if (sample_i) begin
        cred_ok_o <= need_met(
            cmd_cb_i,
            cmd_same_i,
            hold_q && (hring_q == cmd_ring_i),
            cmd_src_i,
            cmd_dst_i,
            a1_q,
            a2_q,
            f1,
            f2
        ) && !bar_blk_cmd && !hoff_cmd;
      end
    end
  end

  assign rel_ok_o   = f1 & ~{NDIES{cb_iss_q}};

  // ---------------------------------------------------------------------------------------
  // Credit hold register
  // ---------------------------------------------------------------------------------------
  assign barred_rec = bar_q && (cmd_ring_i == bring_q);
  assign hold_set   = rec_i && cmd_cb_i && !hold_q && !barred_rec && !bar_blk_cmd;
  assign hold_rel   = hold_q && pop_i && (pop_ring_i == hring_q);
  assign hold_clr   = hold_rel || (hold_q && !ring_en_i[hring_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q     <= 1'b0;
      hring_q    <= '0;
      hsrc_q     <= '0;
      hdst_q     <= '0;
      hold_chg_q <= 1'b0;
    end else begin
      hold_chg_q <= hold_set || hold_clr;
      if (hold_set) begin
        hold_q  <= 1'b1;
        hring_q <= cmd_ring_i;
        hsrc_q  <= cmd_src_i;
        hdst_q  <= cmd_dst_i;
      end else if (hold_clr) begin
        hold_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bar after a release. Without it a ring that posts copybacks back to back records the
  // hold again in its next action, and the other rings' commands to the held dies get only
  // the credits beyond the holder's need. A ring may record the hold max(W, 1) times in a
  // row (its turn of the weighted round robin); the release that ends its turn starts a bar:
  // it records the ring (bring_q), the held dies, and owes max(W_r, 1) dispatches to every
  // other ring r whose head then waits for a credit of one of those dies. While a ring owed
  // dispatches waits for a barred die, every other command that needs a credit of a barred
  // die waits (it is not woken for it, and a copyback records no hold), so the owed rings
  // take the returned credits in their weighted round robin order. A ring's debt falls by
  // one at each of its dispatches and ends when it is disabled, or when another ring
  // dispatches while its own head does not wait for a barred die (its turn has passed, as
  // in the arbiter). The bar ends when no debt is left, or when the other commands have
  // taken btgt_q credits of the barred dies (a bound on the bar), and the barred ring may
  // record the hold again. Its copyback may be issued with its credits while the bar stands
  // and no owed ring waits for a barred die, as any waiting descriptor.
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NSQ; r++) begin
        if (!ring_en_i[r] || (pop_i && (pop_ring_i == 2'(r)))) begin
          wt_q[r] <= 1'b0;
        end else if (rec_i && (cmd_ring_i == 2'(r))) begin
          wt_q[r] <= 1'b1;
        end
      end
    end
  end

  // The other rings' weights at a release (weights are registers: three 8-bit adds).
  always_comb begin
    btgt = '0;
    for (int unsigned r = 0; r < NSQ; r++) begin
      if (hring_q != 2'(r)) begin
        btgt = btgt + WSUM_W'(wmax(weight_i[r]));
      end
    end
  end

  function automatic logic held_die(logic [DIE_W-1:0] d, logic [DIE_W-1:0] a, logic [DIE_W-1:0] b);
    return (d == a) || (d == b);
  endfunction
  // A command needs a credit of die a or b (a copyback: of its source or destination die).
  function automatic logic touch_die(logic [DIE_W-1:0] src, logic [DIE_W-1:0] dst, logic cb,
                                     logic [DIE_W-1:0] a, logic [DIE_W-1:0] b);
    return held_die(src, a, b) || (cb && held_die(dst, a, b));
  endfunction

  // Rings owed dispatches at a release: waiting for a credit of a held die (a copyback for
  // one of its two dies).
  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      pend_set[r] = wt_q[r] && ring_en_i[r] && (hring_q != 2'(r)) &&
          (held_die(blk_src_i[r], hsrc_q, hdst_q) ||
           (blk_cb_i[r] && held_die(blk_dst_i[r], hsrc_q, hdst_q)));
    end
  end

  // Rings whose waiting command needs a barred die; the rings held off them.
  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      pend[r] = (pcnt_q[r] != '0);
      touch[r] = held_die(blk_src_i[r], bsrc_q, bdst_q) ||
          (blk_cb_i[r] && held_die(blk_dst_i[r], bsrc_q, bdst_q));
    end
    resv = bar_q && ((pend & wt_q & touch) != '0);
    for (int unsigned r = 0; r < NSQ; r++) begin
      bar_blk[r] = resv && !pend[r] && touch[r];
    end
    bar_blk_cmd = resv && !pend[cmd_ring_i] &&
        (held_die(cmd_src_i, bsrc_q, bdst_q) || (cmd_cb_i && held_die(cmd_dst_i, bsrc_q, bdst_q)));
  end

  // Releases of one ring in a row; the one that ends its turn starts the bar.
  assign hcnt_next = (lrel_q && (lring_q == hring_q) && (hcnt_q != '1)) ? hcnt_q + 8'd1 : 8'd1;
  // A copyback of the last holder's ring to the last held dies issued in its round without
  // the hold (its credits were there) counts in its turn as a release does.
  assign h_free = iss_i && !hold_q && hact && cmd_cb_i && (cmd_ring_i == hring_q) &&
      (cmd_src_i == hsrc_q) && (cmd_dst_i == hdst_q);
  assign h_turn = hold_rel || h_free;
  assign bar_go = h_turn && (hcnt_next >= wmax(weight_i[hring_q]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hcnt_q  <= '0;
      lring_q <= '0;
      lrel_q  <= 1'b0;
    end else if (h_turn) begin
      hcnt_q  <= bar_go ? 8'd0 : hcnt_next;
      lring_q <= hring_q;
      lrel_q  <= !bar_go;
    end
  end

  // Credits of the barred dies taken in this cycle by commands other than the barred ring's.
  assign bar_take = 3'(iss_i && (cmd_ring_i != bring_q) && held_die(
      cmd_src_i, bsrc_q, bdst_q
  )) + 3'(iss_i && (cmd_ring_i != bring_q) && cmd_cb_i && held_die(
      cmd_dst_i, bsrc_q, bdst_q
  )) + 3'(rel_i && held_die(
      rel_die_i, bsrc_q, bdst_q
  ));
  assign bar_end = (pend == '0) || (bcnt_q >= BCNT_W'(btgt_q)) || !ring_en_i[bring_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bar_q   <= 1'b0;
      bring_q <= '0;
      bsrc_q  <= '0;
      bdst_q  <= '0;
      pcnt_q  <= '0;
      bcnt_q  <= '0;
      btgt_q  <= '0;
    end else if (bar_go) begin
      bar_q   <= 1'b1;
      bring_q <= hring_q;
      bsrc_q  <= hsrc_q;
      bdst_q  <= hdst_q;
      bcnt_q  <= '0;
      btgt_q  <= btgt;
      for (int unsigned r = 0; r < NSQ; r++) begin
        pcnt_q[r] <= pend_set[r] ? towe_q[r] : 8'd0;
      end
    end else if (bar_q) begin
      if (bar_end) begin
        bar_q  <= 1'b0;
        pcnt_q <= '0;
      end else begin
        for (int unsigned r = 0; r < NSQ; r++) begin
          if (!ring_en_i[r]) begin
            pcnt_q[r] <= '0;
          end else if (pop_i && (pop_ring_i == 2'(r)) && pend[r]) begin
            pcnt_q[r] <= pcnt_q[r] - 8'd1;
          end else if (pop_i && (pop_ring_i != 2'(r)) && !(wt_q[r] && touch[r])) begin
            pcnt_q[r] <= '0;
          end
        end
      end
      // Stops counting at the target (the bar then ends): no wrap.
      if (bcnt_q < BCNT_W'(btgt_q)) begin
        bcnt_q <= bcnt_q + BCNT_W'(bar_take);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Takes in the round. The credits beyond the holder's need go to whichever waiting ring
  // the arbiter reaches next, not by weight. The round of the last holder's ring h lasts
  // while its hold stands, its bar stands or its head is a copyback waiting for the held
  // dies (hact). Per ring r != h a count of its dispatches to the held dies in the round:
  // once it has reached max(W_r, 1) the ring is held off the held dies for the rest of the
  // round (it waits as for a missing credit and is not woken for them), and a bar owes each
  // ring max(W_r, 1) less its count. The counts start again at each bar end and at a hold
  // recorded by another ring or of other dies. Every stage is registered: the take (tk_q),
  // the count, its compare and difference with the weight (texh_q, towe_q) and the
  // hold-off of a waiting ring (hoff_q); the checked command's with cred_ok_o.
  // ---------------------------------------------------------------------------------------
  assign tctx_new = hold_set && ((cmd_ring_i != hring_q) || (cmd_src_i != hsrc_q) ||
      (cmd_dst_i != hdst_q));
  // The round of the last holder's ring: its hold stands, its bar stands, or its head is a
  // copyback that waits for credits of the last held dies.
  assign hact = hold_q || bar_q || (wt_q[hring_q] && blk_cb_i[hring_q] &&
      (blk_src_i[hring_q] == hsrc_q) && (blk_dst_i[hring_q] == hdst_q));
  assign bar_clr = bar_q && bar_end;

  always_comb begin
    for (int unsigned r = 0; r < NSQ; r++) begin
      tk[r] = iss_i && hact && (cmd_ring_i == 2'(r)) && (hring_q != 2'(r)) &&
          touch_die(cmd_src_i, cmd_dst_i, cmd_cb_i, hsrc_q, hdst_q);
      // The waiting command of the next cycle: the checked one when it waits now.
      hoff[r] = hact && (hring_q != 2'(r)) && texh_q[r] &&
          ((rec_i && (cmd_ring_i == 2'(r))) ?
           touch_die(cmd_src_i, cmd_dst_i, cmd_cb_i, hsrc_q, hdst_q) :
          touch_die(blk_src_i[r], blk_dst_i[r], blk_cb_i[r], hsrc_q, hdst_q));
    end
  end

  assign hoff_cmd = hact && (hring_q != cmd_ring_i) && texh_q[cmd_ring_i] && touch_die(
      cmd_src_i, cmd_dst_i, cmd_cb_i, hsrc_q, hdst_q
  );
  assign blk_off = bar_blk | hoff_q;

  // Dispatches still owed to a ring of weight w that has taken cnt: max(w, 1) - cnt, or 0.
  function automatic logic [7:0] owed(logic [TCNT_W-1:0] cnt, logic [7:0] w);
    return (cnt >= wmax(w)) ? 8'd0 : wmax(w) - cnt;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tk_q   <= '0;
      tcnt_q <= '0;
      texh_q <= '0;
      towe_q <= '0;
      hoff_q <= '0;
    end else begin
      tk_q   <= tk;
      hoff_q <= hoff;
      for (int unsigned r = 0; r < NSQ; r++) begin
        if (!ring_en_i[r] || bar_clr || tctx_new) begin
          tcnt_q[r] <= '0;
          texh_q[r] <= 1'b0;
          towe_q[r] <= wmax(weight_i[r]);
        end else begin
          // Saturating (never reached: asserted).
          if (tk_q[r] && (tcnt_q[r] != '1)) begin
            tcnt_q[r] <= tcnt_q[r] + TCNT_W'(1);
          end
          texh_q[r] <= (tcnt_q[r] >= wmax(weight_i[r]));
          towe_q[r] <= owed(tcnt_q[r], weight_i[r]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic iss_holder;
  assign iss_holder = iss_i && hold_q && (cmd_ring_i == hring_q);

  for (genvar d = 0; d < NDIES; d++) begin : g_a_die
    // Never more taken than available, never above the queue depth.
    a_take_avail :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(take[d]) <= 32'(avail_q[d]));
    a_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(avail_q[d]) + 32'(cmd_credit_i[d]) <= MAX);
    a_flags :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (a1_q[d] == (avail_q[d] != '0)) && (a2_q[d] == (32'(avail_q[d]) >= 2)));
    // While the hold is recorded, a take other than the holder's leaves every die the
    // credits the holder needs of it.
    a_hold_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q && (take[d] != '0) && !iss_holder |->
        32'(avail_q[d]) >= 32'(take[d]) + 32'(need[d]));
  end
  // A copyback takes both of its credits in one cycle: one of each die, or two of one die.
  a_cb_two_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iss_i && cmd_cb_i |-> !rel_i && (take[cmd_src_i] != '0) && (take[cmd_dst_i] != '0) &&
      (!cmd_same_i || (take[cmd_src_i] == 2'd2)) && (cmd_same_i == (cmd_src_i == cmd_dst_i)));
  a_iss_rel_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(iss_i && rel_i));
  // The holder's ring acts on nothing but its copyback; its issue names the held dies and
  // clears the hold.
  a_holder_head_cb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (iss_i || rec_i) && hold_q && (cmd_ring_i == hring_q) |-> cmd_cb_i);
  a_holder_dies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iss_holder |-> (cmd_src_i == hsrc_q) && (cmd_dst_i == hdst_q));
  a_holder_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_holder |=> !hold_q);
  // The hold is recorded only while empty and kept until it is cleared.
  a_hold_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q && !hold_clr |=> hold_q && $stable(
      hring_q
  ) && $stable(
      hsrc_q
  ) && $stable(
      hdst_q
  ));
  a_rec_ring_en :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_i |-> ring_en_i[cmd_ring_i]);
  // No parity program leaves its slot in the cycle after a copyback.
  a_no_rel_after_cb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cb_iss_q |-> !rel_i);
  // Bar: the barred ring is owed nothing; no ring is owed more than its weight; the bar
  // never counts past its target by more than one cycle's takes, and it ends in the cycle
  // after its condition unless a release replaces it.
  a_bar_not_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_q |-> !pend[bring_q]);
  for (genvar r = 0; r < NSQ; r++) begin : g_a_pend
    a_pend_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pcnt_q[r] <= wmax(weight_i[r]));
  end
  a_bar_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(bcnt_q) <= 32'(btgt_q) + 3);
  a_bar_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bar_q && bar_end && !bar_go |=> !bar_q);
  // While a ring owed a dispatch waits for a barred die, no other command takes a credit of
  // a barred die (the parity program releases aside).
  a_bar_resv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resv && iss_i && !pend[cmd_ring_i] |->
      !held_die(
      cmd_src_i, bsrc_q, bdst_q
  ) && !(cmd_cb_i && held_die(
      cmd_dst_i, bsrc_q, bdst_q
  )));
  // While the barred ring is barred its copyback records no hold, and it is woken only by
  // its credits.
  a_bar_no_rec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_i && cmd_cb_i && !hold_q && bar_q && (cmd_ring_i == bring_q) |=> !hold_q);
  // Takes in the round: a ring whose count has reached its weight takes no credit of a held
  // die in the round; the count never wraps; a count update never meets a bar start or a
  // new hold, and a bar starts from the counts' registered differences.
  for (genvar r = 0; r < NSQ; r++) begin : g_a_tcnt
    a_tcnt_exh :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tk[r] |-> !texh_q[r]);
    a_tcnt_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tk_q[r] |-> (tcnt_q[r] != '1));
    a_tcnt_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tk_q[r] |-> !bar_go && !tctx_new);
    a_towe :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bar_go |-> (towe_q[r] == owed(
        tcnt_q[r], weight_i[r]
    )));
  end
  a_bar_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bar_q && !hold_q && blk_cb_i[bring_q] && wake_o[bring_q] |->
      need_met(
      blk_cb_i[bring_q],
      blk_same_i[bring_q],
      1'b0,
      blk_src_i[bring_q],
      blk_dst_i[bring_q],
      a1_q,
      a2_q,
      f1,
      f2
  ));
`endif

endmodule

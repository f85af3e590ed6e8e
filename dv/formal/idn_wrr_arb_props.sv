// idn_wrr_arb_props: formal wrapper of idn_wrr_arb.
// Function: free requests, weights (changing at any time), acknowledge, lock and cancel
//   under the environment rules of idn_wrr_arb, assumed here and asserted there: an
//   unacknowledged grant keeps its request (a_req_held), cancel_i only ends a held or locked
//   grant and never comes with an acknowledge (a_cancel_held). One-expression assertions
//   with explicit previous-cycle registers; their concurrent SVA in idn_wrr_arb: one-hot or
//   zero grant (a_gnt_onehot), grant only to a requester (a_gnt_to_req), a grant whenever
//   the arbiter is free and someone requests (a_gnt_if_req), one turn owner
//   (a_owner_onehot), an unacknowledged grant held (a_gnt_held), a locked grant only to its
//   owner (a_gnt_locked), a cancel frees the arbiter and counts no transfer (a_cancel_free,
//   a_cancel_no_count), fairness within (N - 1) * (2^WEIGHT_W - 1) transfers of others
//   (a_fair) and, while no weight changes, within the sum of the others' weights
//   (a_fair_weights), weights honoured per turn: at most max(weight, 1) transfers of one
//   requester while another waits (a_turn_max) and, while its turn lasts, the free arbiter
//   grants the turn owner (a_turn_kept). Added here: the index matches the grant.
// Latency, handshakes: none (verification only).
module idn_wrr_arb_props #(
    parameter int unsigned N        = 4,
    parameter int unsigned WEIGHT_W = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [N-1:0]               req_i,
    input logic [N-1:0][WEIGHT_W-1:0] weight_i,
    input logic                       ack_i,
    input logic                       lock_i,
    input logic                       cancel_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned FAIR_MAX = (N - 1) * ((1 << WEIGHT_W) - 1);
  localparam int unsigned CNT_W = $clog2(FAIR_MAX + 2) + 1;

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             xfer_end;

  idn_wrr_arb #(
      .N       (N),
      .WEIGHT_W(WEIGHT_W)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .weight_i (weight_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (ack_i),
      .lock_i   (lock_i),
      .cancel_i (cancel_i)
  );

  assign xfer_end = ack_i && !lock_i && (gnt != '0);

  // Previous-cycle registers
  logic                              live_q;
  logic [       N-1:0]               prev_gnt_q;
  logic                              prev_ack_q;
  logic                              prev_cancel_q;
  logic [       N-1:0][WEIGHT_W-1:0] prev_weight_q;
  logic [       N-1:0]               prev_mask_q;
  logic [       N-1:0]               prev_owner_q;
  logic [WEIGHT_W-1:0]               prev_used_q;
  logic                              locked_q;
  logic [       N-1:0]               lock_owner_q;

  logic                              init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= 1'b0;
      prev_gnt_q    <= '0;
      prev_ack_q    <= 1'b0;
      prev_cancel_q <= 1'b0;
      prev_weight_q <= '0;
      prev_mask_q   <= '0;
      prev_owner_q  <= '0;
      prev_used_q   <= '0;
      locked_q      <= 1'b0;
      lock_owner_q  <= '0;
    end else begin
      live_q        <= 1'b1;
      prev_gnt_q    <= gnt;
      prev_ack_q    <= ack_i;
      prev_cancel_q <= cancel_i;
      prev_weight_q <= weight_i;
      prev_mask_q   <= u_dut.prio_mask_q;
      prev_owner_q  <= u_dut.owner_q;
      prev_used_q   <= u_dut.used_q;
      if (cancel_i) begin
        locked_q <= 1'b0;
      end else if (ack_i && (gnt != '0)) begin
        locked_q     <= lock_i;
        lock_owner_q <= gnt;
      end
    end
  end

  // Environment
  always @(*) begin
    if (init_q) assume (!rst_ni);
    // a_req_held: an unacknowledged, uncancelled grant keeps its request
    if (rst_ni && live_q && (prev_gnt_q != '0) && !prev_ack_q && !prev_cancel_q) begin
      assume ((prev_gnt_q & req_i) != '0);
    end
    // a_cancel_held
    if (rst_ni) assume (!cancel_i || (u_dut.held && !ack_i));
  end

  // Weights: a weight of 0 counts as 1.
  logic [N-1:0][CNT_W-1:0] wt;
  logic [N-1:0][CNT_W-1:0] wsum_others;
  logic [N-1:0]            w_chg;
  logic                    any_w_chg;
  always @(*) begin
    any_w_chg = 1'b0;
    for (int i = 0; i < N; i++) begin
      wt[i]    = (weight_i[i] == '0) ? CNT_W'(1) : CNT_W'(weight_i[i]);
      w_chg[i] = live_q && (weight_i[i] != prev_weight_q[i]);
      any_w_chg |= w_chg[i];
    end
    for (int i = 0; i < N; i++) begin
      wsum_others[i] = '0;
      for (int j = 0; j < N; j++) begin
        if (j != i) wsum_others[i] += wt[j];
      end
    end
  end

  // Counters. others: transfers of others while i keeps requesting (ow: also while no
  // weight changes); pair: transfers of i while j keeps requesting and i's weight holds;
  // run: transfers of i since the last transfer of another, modulo its weight (valid while
  // its weight holds).
  logic [N-1:0][CNT_W-1:0]            others_q;
  logic [N-1:0][CNT_W-1:0]            ow_q;
  logic [N-1:0][    N-1:0][CNT_W-1:0] pair_q;
  logic [N-1:0][CNT_W-1:0]            run_q;
  logic [N-1:0]                       run_ok_q;

  for (genvar i = 0; i < N; i++) begin : g_cnt
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        others_q[i] <= '0;
        ow_q[i]     <= '0;
        run_q[i]    <= '0;
        run_ok_q[i] <= 1'b1;
      end else begin
        if (!req_i[i] || gnt[i]) begin
          others_q[i] <= '0;
        end else if (xfer_end && (others_q[i] <= CNT_W'(FAIR_MAX))) begin
          others_q[i] <= others_q[i] + CNT_W'(1);
        end
        if (!req_i[i] || gnt[i] || any_w_chg) begin
          ow_q[i] <= '0;
        end else if (xfer_end && (ow_q[i] <= CNT_W'(FAIR_MAX))) begin
          ow_q[i] <= ow_q[i] + CNT_W'(1);
        end
        if (xfer_end && !gnt[i]) begin
          run_q[i]    <= '0;
          run_ok_q[i] <= !w_chg[i];
        end else if (w_chg[i]) begin
          run_ok_q[i] <= 1'b0;
        end else if (xfer_end && gnt[i]) begin
          run_q[i] <= (run_q[i] + CNT_W'(1) >= wt[i]) ? '0 : run_q[i] + CNT_W'(1);
        end
      end
    end
    for (genvar j = 0; j < N; j++) begin : g_pair
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pair_q[i][j] <= '0;
        end else if ((i == j) || !req_i[j] || gnt[j] || w_chg[i]) begin
          pair_q[i][j] <= '0;
        end else if (xfer_end && gnt[i] && (pair_q[i][j] <= CNT_W'(FAIR_MAX))) begin
          pair_q[i][j] <= pair_q[i][j] + CNT_W'(1);
        end
      end
    end
  end

  logic [IDX_W-1:0] idx_ref;
  logic [    N-1:0] fair_ok;
  logic [    N-1:0] fair_w_ok;
  logic [    N-1:0] turn_max_ok;
  logic [    N-1:0] turn_kept_ok;
  always @(*) begin
    idx_ref = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) idx_ref = IDX_W'(i);
      fair_ok[i] = others_q[i] <= CNT_W'(FAIR_MAX);
      fair_w_ok[i] = any_w_chg || (ow_q[i] <= wsum_others[i]);
      // In the cycle of a weight change the counts still refer to the former weight.
      turn_max_ok[i] = 1'b1;
      for (int j = 0; j < N; j++) begin
        turn_max_ok[i] &= pair_q[i][j] <= wt[i];
      end
      turn_max_ok[i] |= w_chg[i];
      turn_kept_ok[i] = !(run_ok_q[i] && (run_q[i] != '0) && !w_chg[i] && req_i[i] &&
                          !u_dut.held) || gnt[i];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // a_gnt_onehot
      assert ((gnt & (gnt - N'(1))) == '0);
      // a_gnt_to_req
      assert ((gnt & ~req_i) == '0);
      // a_gnt_if_req
      assert (u_dut.held || (req_i == '0) || (gnt != '0));
      // a_owner_onehot
      assert ((u_dut.owner_q & (u_dut.owner_q - N'(1))) == '0);
      // a_gnt_held
      assert (!(live_q && (prev_gnt_q != '0) && !prev_ack_q && !prev_cancel_q) ||
              (gnt == prev_gnt_q));
      // a_gnt_locked
      assert (!(live_q && locked_q) || ((gnt & ~lock_owner_q) == '0));
      // a_cancel_free
      assert (!(live_q && prev_cancel_q) || !u_dut.held);
      // a_cancel_no_count
      assert (!(live_q && prev_cancel_q) ||
              ((u_dut.prio_mask_q == prev_mask_q) && (u_dut.owner_q == prev_owner_q) &&
               (u_dut.used_q == prev_used_q)));
      // a_fair
      assert (&fair_ok);
      // a_fair_weights
      assert (&fair_w_ok);
      // a_turn_max
      assert (&turn_max_ok);
      // a_turn_kept
      assert (&turn_kept_ok);
      // Index output
      assert (gnt_idx == idx_ref);
    end
  end

endmodule

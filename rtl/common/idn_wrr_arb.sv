// idn_wrr_arb: weighted round-robin arbiter with grant hold and transfer lock.
// Function: like idn_rr_arb, but the requester whose turn it is keeps the highest
//   priority for up to weight_i[i] transfers (a weight of 0 counts as 1); the turn then
//   passes to the next requester in order. A turn also ends when its owner stops
//   requesting and another requester is served. A grant that is not acknowledged is held;
//   an acknowledge with lock_i keeps the grant for the next beat of the same transfer;
//   cancel_i ends a held or locked grant without counting a transfer (the transfer it was
//   granted for did not take place).
// Latency: combinational grant from req_i; the weight compare acts at the acknowledge.
// Handshakes: ack_i without a grant is ignored (it may be the downstream ready itself);
//   a requester keeps its request until acknowledged.
//   A requester that keeps its request up is served within (N - 1) * (2^WEIGHT_W - 1)
//   transfers of others.
module idn_wrr_arb #(
    parameter  int unsigned N        = 4,
    parameter  int unsigned WEIGHT_W = 8,
    localparam int unsigned IDX_W    = (N > 1) ? $clog2(N) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Requests and their weights (transfers per turn)
    input  logic [    N-1:0]               req_i,
    input  logic [    N-1:0][WEIGHT_W-1:0] weight_i,
    // Grant and its use
    output logic [    N-1:0]               gnt_o,
    output logic [IDX_W-1:0]               gnt_idx_o,
    input  logic                           ack_i,
    input  logic                           lock_i,
    input  logic                           cancel_i
);

  if ((N < 1) || (WEIGHT_W < 1)) begin : g_check_params
    $error("idn_wrr_arb: N and WEIGHT_W must be at least 1");
  end

  logic [       N-1:0] prio_mask_q;  // the turn owner and the requesters above it
  logic [       N-1:0] owner_q;  // requester of the current turn (zero: none)
  logic [WEIGHT_W-1:0] used_q;  // transfers the turn owner has had
  logic [       N-1:0] gnt_q;
  logic                wait_q;
  logic                lock_q;
  logic [       N-1:0] req_masked;
  logic [       N-1:0] pick;
  logic                held;
  logic                xfer_end;
  logic [WEIGHT_W-1:0] gnt_weight;
  logic [WEIGHT_W-1:0] used_next;
  logic                turn_done;

  function automatic logic [N-1:0] lowest_one(logic [N-1:0] v);
    return v & (~v + N'(1));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Grant selection: the owner of the turn is included in the priority mask.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    req_masked = req_i & prio_mask_q;
    pick       = (req_masked != '0) ? lowest_one(req_masked) : lowest_one(req_i);
  end

  assign held     = wait_q || lock_q;
  assign gnt_o    = held ? (gnt_q & req_i) : pick;
  assign xfer_end = ack_i && !lock_i && (gnt_o != '0);

  idn_onehot_to_bin #(
      .N(N)
  ) u_gnt_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .onehot_i(gnt_o),
      .bin_o   (gnt_idx_o)
  );

  // ---------------------------------------------------------------------------------------
  // Turn accounting at the end of a transfer
  // ---------------------------------------------------------------------------------------
  always_comb begin
    gnt_weight = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_weight |= gnt_o[i] ? weight_i[i] : '0;
    end
  end

  always_comb begin
    // Saturating: used_q never exceeds the largest weight, so the increment cannot wrap.
    used_next = ((gnt_o & owner_q) != '0) ? used_q + WEIGHT_W'(1) : WEIGHT_W'(1);
    turn_done = (used_next >= gnt_weight);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '0;
      owner_q     <= '0;
      used_q      <= '0;
    end else if (xfer_end) begin
      if (turn_done) begin
        prio_mask_q <= ~(gnt_o | (gnt_o - N'(1)));
        owner_q     <= '0;
        used_q      <= '0;
      end else begin
        prio_mask_q <= ~(gnt_o - N'(1));
        owner_q     <= gnt_o;
        used_q      <= used_next;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Grant hold
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q  <= '0;
      wait_q <= 1'b0;
      lock_q <= 1'b0;
    end else if (cancel_i) begin
      gnt_q  <= '0;
      wait_q <= 1'b0;
      lock_q <= 1'b0;
    end else begin
      if (gnt_o != '0) begin
        gnt_q  <= gnt_o;
        wait_q <= !ack_i;
      end else begin
        wait_q <= 1'b0;
      end
      if (ack_i && (gnt_o != '0)) begin
        lock_q <= lock_i;
      end
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned FAIR_MAX = (N - 1) * ((1 << WEIGHT_W) - 1);

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_gnt_to_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  a_gnt_if_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held && (req_i != '0) |-> gnt_o != '0);
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q |-> (gnt_q & req_i) != '0);
  a_cancel_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_i |-> held && !ack_i);
  a_owner_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(owner_q));
  // An unacknowledged grant is held; a locked grant stays with its owner; a cancel frees the
  // arbiter and leaves the turn state as it was (no transfer counted).
  a_gnt_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt_o != '0) && !ack_i && !cancel_i |=> gnt_o == $past(
      gnt_o
  ));
  a_gnt_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_q && !cancel_i |-> (gnt_o & ~gnt_q) == '0);
  a_cancel_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_i |=> !held);
  a_cancel_no_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cancel_i |=> $stable(
      prio_mask_q
  ) && $stable(
      owner_q
  ) && $stable(
      used_q
  ));

  // Fairness: while a requester keeps its request up, at most FAIR_MAX transfers of others.
  for (genvar i = 0; i < N; i++) begin : g_fair
    int unsigned others_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        others_q <= 0;
      end else if (!req_i[i] || gnt_o[i]) begin
        others_q <= 0;
      end else if (xfer_end) begin
        others_q <= others_q + 1;
      end
    end
    a_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) others_q <= FAIR_MAX);
  end

  // Weights honoured (a weight of 0 counts as 1). While no weight changes, a waiting
  // requester sees at most the sum of the others' weights in transfers (a_fair_weights);
  // while j waits, i has at most weight_i[i] transfers (a_turn_max); and within its turn (its
  // transfers since the last transfer of another, modulo its weight) the free arbiter
  // grants the turn owner while it requests (a_turn_kept). A count starts again after a
  // change of the weights it depends on; in the cycle of the change it refers to the
  // former weight and is not checked.
  logic [N-1:0][WEIGHT_W-1:0] sva_weight_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_weight_q <= '0;
    end else begin
      sva_weight_q <= weight_i;
    end
  end

  logic        [N-1:0] sva_w_chg;
  logic                sva_any_w_chg;
  int unsigned         sva_wt        [N];
  int unsigned         sva_wsum;
  always_comb begin
    sva_any_w_chg = 1'b0;
    sva_wsum      = 0;
    for (int unsigned i = 0; i < N; i++) begin
      sva_w_chg[i] = weight_i[i] != sva_weight_q[i];
      sva_any_w_chg |= sva_w_chg[i];
      sva_wt[i] = (weight_i[i] == '0) ? 1 : 32'(weight_i[i]);
      sva_wsum += sva_wt[i];
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_turn
    int unsigned ow_q;
    int unsigned run_q;
    logic        run_ok_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ow_q     <= 0;
        run_q    <= 0;
        run_ok_q <= 1'b1;
      end else begin
        if (!req_i[i] || gnt_o[i] || sva_any_w_chg) begin
          ow_q <= 0;
        end else if (xfer_end) begin
          ow_q <= ow_q + 1;
        end
        if (xfer_end && !gnt_o[i]) begin
          run_q    <= 0;
          run_ok_q <= !sva_w_chg[i];
        end else if (sva_w_chg[i]) begin
          run_ok_q <= 1'b0;
        end else if (xfer_end && gnt_o[i]) begin
          run_q <= (run_q + 1 >= sva_wt[i]) ? 0 : run_q + 1;
        end
      end
    end
    a_fair_weights :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sva_any_w_chg |-> ow_q <= sva_wsum - sva_wt[i]);
    a_turn_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_ok_q && (run_q != 0) && !sva_w_chg[i] && req_i[i] && !held |-> gnt_o[i]);

    for (genvar j = 0; j < N; j++) begin : g_pair
      if (j != i) begin : g_other
        int unsigned pair_q;
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            pair_q <= 0;
          end else if (!req_i[j] || gnt_o[j] || sva_w_chg[i]) begin
            pair_q <= 0;
          end else if (xfer_end && gnt_o[i]) begin
            pair_q <= pair_q + 1;
          end
        end
        a_turn_max :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !sva_w_chg[i] |-> pair_q <= sva_wt[i]);
      end
    end
  end
`endif

endmodule

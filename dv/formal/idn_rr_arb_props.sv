// idn_rr_arb_props: formal wrapper of idn_rr_arb.
// Function: free requests, acknowledge and lock (an acknowledge without a grant is allowed
//   and ignored). One-expression assertions with explicit previous-cycle registers; their
//   concurrent SVA in idn_rr_arb: one-hot or
//   zero grant (a_gnt_onehot), grant only to a requester (a_gnt_to_req), a grant whenever
//   the arbiter is free and someone requests (a_gnt_if_req), fairness: fewer than N
//   transfers of others end while a requester keeps its request up (a_fair). Added here:
//   the index matches the grant, an unacknowledged grant is held while its requester
//   keeps requesting, and a locked grant only goes to the lock owner.
// Latency, handshakes: none (verification only).
module idn_rr_arb_props #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         ack_i,
    input logic         lock_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned FAIR_W = $clog2(N + 1) + 1;

  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             xfer_end;

  idn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (ack_i),
      .lock_i   (lock_i)
  );

  assign xfer_end = ack_i && !lock_i && (gnt != '0);

  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // Previous-cycle registers and the lock owner.
  logic         live_q;
  logic [N-1:0] prev_gnt_q;
  logic         prev_ack_q;
  logic         locked_q;
  logic [N-1:0] lock_owner_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      prev_gnt_q   <= '0;
      prev_ack_q   <= 1'b0;
      locked_q     <= 1'b0;
      lock_owner_q <= '0;
    end else begin
      live_q     <= 1'b1;
      prev_gnt_q <= gnt;
      prev_ack_q <= ack_i;
      if (ack_i && (gnt != '0)) begin
        locked_q     <= lock_i;
        lock_owner_q <= gnt;
      end
    end
  end

  // Fairness counters: transfers of others that end while requester i waits.
  logic [N-1:0][FAIR_W-1:0] others_q;

  for (genvar i = 0; i < N; i++) begin : g_fair
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        others_q[i] <= '0;
      end else if (!req_i[i] || gnt[i]) begin
        others_q[i] <= '0;
      end else if (xfer_end && (others_q[i] <= FAIR_W'(N))) begin
        others_q[i] <= others_q[i] + FAIR_W'(1);
      end
    end
  end

  logic [N-1:0] fair_ok;
  logic [IDX_W-1:0] idx_ref;
  always @(*) begin
    idx_ref = '0;
    for (int i = 0; i < N; i++) begin
      fair_ok[i] = (others_q[i] < FAIR_W'(N));
      if (gnt[i]) idx_ref = IDX_W'(i);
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
      // a_fair
      assert (&fair_ok);
      // Index output
      assert (gnt_idx == idx_ref);
      // Unacknowledged grant held while its requester keeps requesting
      assert (!(live_q && (prev_gnt_q != '0) && !prev_ack_q && ((prev_gnt_q & req_i) != '0))
              || (gnt == prev_gnt_q));
      // A locked grant goes to the lock owner only
      assert (!(live_q && locked_q) || ((gnt & ~lock_owner_q) == '0));
    end
  end

endmodule

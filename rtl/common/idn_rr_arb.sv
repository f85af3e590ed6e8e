// idn_rr_arb: round-robin arbiter with grant hold and transfer lock.
// Function: grants one of N requesters (one-hot gnt_o, index gnt_idx_o). The requester
//   after the last one served has the highest priority, so a requester that keeps its
//   request up is served within N transfers. A grant that is not acknowledged (ack_i) is
//   held in the next cycle, so a valid/ready multiplexer behind it keeps its payload
//   stable. An acknowledge with lock_i keeps the grant for the next beat of a multi-beat
//   transfer, even across cycles without a request; an acknowledge without lock_i ends
//   the transfer and moves the priority past the winner.
// Latency: combinational grant from req_i (no request-to-grant cycle).
// Handshakes: ack_i without a grant is ignored (it may be the downstream ready itself);
//   a requester keeps its request until acknowledged.
module idn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Requests
    input  logic [    N-1:0] req_i,
    // Grant and its use
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o,
    input  logic             ack_i,
    input  logic             lock_i
);

  if (N < 1) begin : g_check_n
    $error("idn_rr_arb: N must be at least 1");
  end

  logic [N-1:0] prio_mask_q;  // requesters above the last one served
  logic [N-1:0] gnt_q;  // last grant given
  logic         wait_q;  // last grant not acknowledged: hold it
  logic         lock_q;  // multi-beat transfer in progress: hold it
  logic [N-1:0] req_masked;
  logic [N-1:0] pick;
  logic         held;
  logic         xfer_end;

  // Lowest set bit of a vector.
  function automatic logic [N-1:0] lowest_one(logic [N-1:0] v);
    return v & (~v + N'(1));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Grant selection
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
  // State
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '0;
      gnt_q       <= '0;
      wait_q      <= 1'b0;
      lock_q      <= 1'b0;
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
      if (xfer_end) begin
        // Bits strictly above the winner.
        prio_mask_q <= ~(gnt_o | (gnt_o - N'(1)));
      end
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_gnt_to_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  a_gnt_if_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held && (req_i != '0) |-> gnt_o != '0);
  // A granted requester keeps its request until the acknowledge.
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q |-> (gnt_q & req_i) != '0);

  // Fairness: while a requester keeps its request up, fewer than N transfers of others end.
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
    assert property (@(posedge clk_i) disable iff (!rst_ni) others_q < N);
  end
`endif

endmodule

// idn_buf_rr_arb: round-robin arbiter over N requesters.
// Function: grants one of the asserted requests, one-hot. The search starts at the
//   requester after the last one granted, so a request held high is granted within N
//   grants (no starvation). The priority moves only when adv_i reports that the grant was
//   used, so a granted requester that was not served keeps its turn.
// Latency: combinational grant; the priority pointer updates at the clock edge.
// Handshakes: none; req_i may depend on nothing of this module.
module idn_buf_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // Requests and grant
    input  logic [N-1:0] req_i,
    input  logic         adv_i,   // the grant of this cycle was used: rotate past it
    output logic [N-1:0] gnt_o
);

  // Requesters at or above the pointer have priority over those below it.
  logic [N-1:0] mask_q;
  logic [N-1:0] req_hi;
  logic [N-1:0] gnt_hi;
  logic [N-1:0] gnt_all;

  if (N < 1) begin : g_check
    $error("idn_buf_rr_arb: N must be at least 1");
  end

  assign req_hi  = req_i & mask_q;
  // Isolate the lowest set bit.
  assign gnt_hi  = req_hi & ~(req_hi - N'(1));
  assign gnt_all = req_i & ~(req_i - N'(1));
  assign gnt_o   = (req_hi != '0) ? gnt_hi : gnt_all;

  // Next pointer: every requester strictly above the one granted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (adv_i && (gnt_o != '0)) begin
      mask_q <= ~((gnt_o << 1) - N'(1));
    end
  end

`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("idn_buf_rr_arb: grant not one-hot");
  a_gnt_in_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("idn_buf_rr_arb: grant without request");
  a_gnt_if_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("idn_buf_rr_arb: requests but no grant");
`endif

endmodule

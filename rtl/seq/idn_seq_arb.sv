// idn_seq_arb: bus job arbiter of the channel sequencer.
// Function: while the bus engine is idle and the arbiter is not blocked, grants one die
//   context's bus job. Short jobs (operation start, status poll) go before data output, so
//   dies start their array operations early and the bus fills with their data later;
//   within a class the dies take turns (round robin from the die after the last grant).
// Latency: combinational grant.
// Handshakes: grant_o is a one-hot pulse, taken by the bus engine in the same cycle.
module idn_seq_arb #(
    parameter  int unsigned D  = 4,
    localparam int unsigned IW = (D > 1) ? $clog2(D) : 1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          en_i,     // bus engine idle and no channel reset in progress
    input  logic [ D-1:0] req_i,
    input  logic [ D-1:0] long_i,   // the request is a data output
    output logic [ D-1:0] grant_o,
    output logic [IW-1:0] sel_o
);

  if ((D < 2) || (D != (1 << IW))) begin : g_check_d
    $error("idn_seq_arb: D must be a power of two of at least 2");
  end

  logic [IW-1:0] ptr_q;
  logic [ D-1:0] short_req;
  logic          found;

  assign short_req = req_i & ~long_i;

  // Round robin over one request vector: first requester at or after ptr_q.
  function automatic logic [IW:0] rr_pick(logic [D-1:0] r, logic [IW-1:0] ptr);
    logic [IW:0] res;
    res = '0;
    for (int unsigned k = 0; k < D; k++) begin
      logic [IW-1:0] i;
      i = ptr + IW'(k);  // wraps at D (a power of two)
      if (r[i] && !res[IW]) res = {1'b1, i};
    end
    return res;
  endfunction

  always_comb begin
    logic [IW:0] ps;
    logic [IW:0] pl;
    ps = rr_pick(short_req, ptr_q);
    pl = rr_pick(req_i, ptr_q);
    if (ps[IW]) begin
      found = 1'b1;
      sel_o = ps[IW-1:0];
    end else begin
      found = pl[IW];
      sel_o = pl[IW-1:0];
    end
  end

  always_comb begin
    grant_o = '0;
    if (en_i && found) grant_o[sel_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (en_i && found) begin
      ptr_q <= sel_o + IW'(1);
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
`endif

endmodule

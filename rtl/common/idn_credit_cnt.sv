// idn_credit_cnt: credit counter for a credited interface.
// Function: counts the credits available to a sender, MAX after reset. take_i spends one
//   credit (a send); ret_i returns that many credits in the cycle (several returns per
//   cycle, up to MAX_RET). A take and returns in the same cycle are netted.
// Latency: avail_o and has_credit_o are registered; a returned credit can be spent in the
//   next cycle.
// Handshakes: take_i only while has_credit_o is high (no take against a credit returned in
//   the same cycle); the receiver never returns more credits than are outstanding.
module idn_credit_cnt #(
    parameter  int unsigned MAX     = 4,
    parameter  int unsigned MAX_RET = 1,
    localparam int unsigned CNT_W   = $clog2(MAX + 1),
    localparam int unsigned RET_W   = $clog2(MAX_RET + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Sender side
    input  logic             take_i,
    output logic             has_credit_o,
    output logic [CNT_W-1:0] avail_o,
    // Credit return from the receiver
    input  logic [RET_W-1:0] ret_i
);

  localparam int unsigned SUM_W = CNT_W + 1;
  localparam logic [CNT_W-1:0] MAX_CNT = CNT_W'(MAX);

  if ((MAX < 1) || (MAX_RET < 1) || (MAX_RET > MAX)) begin : g_check_params
    $error("idn_credit_cnt: need 1 <= MAX_RET <= MAX");
  end

  logic [CNT_W-1:0] avail_q;
  logic             has_credit_q;
  logic [SUM_W-1:0] avail_next;

  // avail_q + ret_i <= MAX and take only with a credit, so the result is in 0..MAX.
  always_comb begin
    avail_next = SUM_W'(avail_q) + SUM_W'(ret_i) - SUM_W'(take_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q      <= MAX_CNT;
      has_credit_q <= 1'b1;
    end else begin
      avail_q      <= CNT_W'(avail_next);
      has_credit_q <= (avail_next != '0);
    end
  end

  assign avail_o      = avail_q;
  assign has_credit_o = has_credit_q;

`ifndef SYNTHESIS
  a_no_take_without_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> has_credit_o);
  // Never above MAX: returns never exceed the outstanding credits.
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    SUM_W'(avail_q) + SUM_W'(ret_i) <= SUM_W'(MAX));
  a_ret_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(ret_i) <= MAX_RET);
  a_avail_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(avail_q) <= MAX);
  a_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) has_credit_o == (avail_q != '0));
`endif

endmodule

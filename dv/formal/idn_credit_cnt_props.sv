// idn_credit_cnt_props: formal wrapper of idn_credit_cnt.
// Function: free take and return inputs under the environment rules of idn_credit_cnt,
//   assumed here and asserted there: a take only with a credit (a_no_take_without_credit),
//   returns never above the outstanding credits (a_no_overflow) nor above MAX_RET
//   (a_ret_max). One-expression assertions with previous-cycle registers: never above MAX
//   (a_avail_max), has_credit_o matches the count (a_has_credit); added here: the count
//   equals MAX minus a reference count of outstanding credits, and each step is the
//   previous count plus the returns minus the take (never below zero follows).
// Latency, handshakes: none (verification only).
module idn_credit_cnt_props #(
    parameter int unsigned MAX     = 5,
    parameter int unsigned MAX_RET = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           take_i,
    input logic [$clog2(MAX_RET + 1)-1:0] ret_i
);

  localparam int unsigned CNT_W = $clog2(MAX + 1);
  localparam int unsigned RET_W = $clog2(MAX_RET + 1);
  localparam int unsigned SUM_W = CNT_W + 2;

  logic             has_credit;
  logic [CNT_W-1:0] avail;

  idn_credit_cnt #(
      .MAX    (MAX),
      .MAX_RET(MAX_RET)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .take_i      (take_i),
      .has_credit_o(has_credit),
      .avail_o     (avail),
      .ret_i       (ret_i)
  );

  // Reference: credits outstanding at the receiver.
  logic [SUM_W-1:0] outstanding_q;
  logic             live_q;
  logic [CNT_W-1:0] prev_avail_q;
  logic             prev_take_q;
  logic [RET_W-1:0] prev_ret_q;

  logic             init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @(*) begin
    if (init_q) assume (!rst_ni);
    // a_no_take_without_credit
    assume (!take_i || has_credit);
    // a_no_overflow: at most the outstanding credits come back
    assume (SUM_W'(ret_i) <= outstanding_q);
    // a_ret_max
    assume (ret_i <= RET_W'(MAX_RET));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      live_q        <= 1'b0;
      prev_avail_q  <= '0;
      prev_take_q   <= 1'b0;
      prev_ret_q    <= '0;
    end else begin
      outstanding_q <= outstanding_q + SUM_W'(take_i) - SUM_W'(ret_i);
      live_q        <= 1'b1;
      prev_avail_q  <= avail;
      prev_take_q   <= take_i;
      prev_ret_q    <= ret_i;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // a_avail_max
      assert (avail <= CNT_W'(MAX));
      // a_has_credit
      assert (has_credit == (avail != '0));
      // Reference count
      assert (SUM_W'(avail) + outstanding_q == SUM_W'(MAX));
      // Step
      assert (!live_q ||
              (SUM_W'(avail) == SUM_W'(prev_avail_q) + SUM_W'(prev_ret_q) - SUM_W'(prev_take_q)));
    end
  end

endmodule

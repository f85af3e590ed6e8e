// idn_fifo_props: formal wrapper of idn_fifo.
// Function: free inputs (valid, 2-bit data, ready), reset in the first cycle, a reference
//   model (entry count and an in-order queue of the words) and one-expression assertions
//   with explicit previous-cycle registers. Properties and their concurrent SVA in
//   idn_fifo: count bound (a_count_max), no push at DEPTH (a_no_push_full), no pop
//   without an entry (a_no_pop_empty), output held while stalled (a_out_stable); plus the
//   reference model checks: count, ready and valid, and the data order. a_in_stable
//   constrains the environment and is not assumed: the proof holds for any input.
// Latency, handshakes: none (verification only).
module idn_fifo_props #(
    parameter int unsigned DEPTH        = 4,
    parameter bit          FALL_THROUGH = 1'b0,
    parameter bit          USE_RAM      = 1'b0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input logic [1:0] in_data_i,
    input logic       out_ready_i
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             in_ready;
  logic             out_valid;
  logic [      1:0] out_data;
  logic [CNT_W-1:0] count;
  logic             push;
  logic             pop;

  idn_fifo #(
      .T           (logic [1:0]),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH),
      .USE_RAM     (USE_RAM)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // Reset in the first cycle.
  logic init_q = 1'b1;
  always @(posedge clk_i) init_q <= 1'b0;
  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  // Reference model: count and queue, head at index 0.
  logic [CNT_W-1:0] ref_cnt_q;
  logic [      1:0] ref_q                                          [DEPTH];
  logic             live_q;  // the previous cycle was out of reset

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q <= '0;
      live_q    <= 1'b0;
    end else begin
      ref_cnt_q <= ref_cnt_q + CNT_W'(push) - CNT_W'(pop);
      live_q    <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (pop) begin
        ref_q[i] <= (i + 1 < DEPTH) ? ref_q[i+1] : ref_q[i];
      end
    end
    if (push) begin
      // Index after the pop of this cycle; a word that passes straight through (pop of an
      // empty fall-through FIFO) is not stored.
      if (!(pop && (ref_cnt_q == '0))) begin
        ref_q[ref_cnt_q-CNT_W'(pop)] <= in_data_i;
      end
    end
  end

  // Previous-cycle registers
  logic       prev_out_valid_q;
  logic       prev_out_ready_q;
  logic [1:0] prev_out_data_q;

  always @(posedge clk_i) begin
    prev_out_valid_q <= out_valid;
    prev_out_ready_q <= out_ready_i;
    prev_out_data_q  <= out_data;
  end

  logic [1:0] ref_head;
  assign ref_head = (ref_cnt_q == '0) ? in_data_i : ref_q[0];

  always @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // a_count_max
      assert (count <= CNT_W'(DEPTH));
      // a_no_push_full
      assert (!push || (count < CNT_W'(DEPTH)));
      // a_no_pop_empty
      assert (!pop || (count != '0) || (FALL_THROUGH && push));
      // a_out_stable
      assert (!(live_q && prev_out_valid_q && !prev_out_ready_q) ||
              (out_valid && (out_data == prev_out_data_q)));
      // Reference model
      assert (count == ref_cnt_q);
      assert (in_ready == (ref_cnt_q != CNT_W'(DEPTH)));
      assert (USE_RAM || (out_valid == ((ref_cnt_q != '0) || (FALL_THROUGH && in_valid_i))));
      assert (!out_valid || (ref_cnt_q != '0) || FALL_THROUGH);
      assert (!out_valid || (out_data == ref_head));
    end
  end

endmodule

// idn_onehot_to_bin_props: formal wrapper of idn_onehot_to_bin.
// Function: a free N-bit input. One-expression assertions, checked in every cycle for every
//   input value: for a one-hot input the output is the index of its set bit (a reference
//   loop, a_bin_set of idn_onehot_to_bin), for a zero input the output is zero. An input
//   with two or more bits set breaks the module's input rule (a_onehot_in) and is not
//   checked. The encoder is combinational, so the proof needs no reset and no state.
// Latency, handshakes: none (verification only).
module idn_onehot_to_bin_props #(
    parameter int unsigned N = 5
) (
    input logic         clk_i,
    input logic [N-1:0] onehot_i
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

  logic [IDX_W-1:0] bin;
  logic [IDX_W-1:0] idx_ref;
  logic             one_hot;

  idn_onehot_to_bin #(
      .N(N)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (1'b1),
      .onehot_i(onehot_i),
      .bin_o   (bin)
  );

  // Reference: the position of the set bit, found by a compare per position.
  always @(*) begin
    idx_ref = '0;
    one_hot = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (onehot_i == (N'(1) << i)) begin
        idx_ref = IDX_W'(i);
        one_hot = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    // a_bin_set, and the index itself
    assert (!one_hot || (onehot_i[bin] && (bin == idx_ref)));
    // A zero input gives index zero
    assert ((onehot_i != '0) || (bin == '0));
  end

endmodule

// idn_onehot_to_bin: one-hot to binary index encoder.
// Function: bin_o is the index of the set bit of onehot_i (an OR of the indices of all set
//   bits, so zero for an all-zero input). Combinational; clk_i and rst_ni clock only the
//   assertion that the input has at most one bit set (unused in synthesis).
// Latency: 0 cycles. Handshakes: none.
module idn_onehot_to_bin #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,     // assertions only
    input  logic             rst_ni,    // assertions only
    input  logic [    N-1:0] onehot_i,
    output logic [IDX_W-1:0] bin_o
);

  if (N < 1) begin : g_check_n
    $fatal(1, "idn_onehot_to_bin: N must be at least 1");
  end

  always_comb begin
    bin_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      bin_o |= onehot_i[i] ? IDX_W'(i) : '0;
    end
  end

`ifndef SYNTHESIS
  // An input with two bits set would give the OR of two indices.
  a_onehot_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(onehot_i))
  else $error("idn_onehot_to_bin: input %0h has more than one bit set", onehot_i);
  // The index names the set bit.
  a_bin_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (onehot_i != '0) |-> onehot_i[bin_o]);
`endif

endmodule

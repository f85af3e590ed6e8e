// idn_onehot_to_bin: one-hot to binary index encoder.
// Function: bin_o is the index of the set bit of onehot_i (an OR of the indices of all set
//   bits, so zero for an all-zero input). Combinational.
// Latency: 0 cycles. Handshakes: none.
module idn_onehot_to_bin #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] onehot_i,
    output logic [IDX_W-1:0] bin_o
);

  always_comb begin
    bin_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      bin_o |= onehot_i[i] ? IDX_W'(i) : '0;
    end
  end

endmodule

// idn_gf_mul: GF(2^M) multiplier cell (combinational).
// Function: p_o = a_i * b_i in GF(2^M) with the specification's primitive polynomial; an
//   element's bit i is the coefficient of alpha^i. An M x M AND array forms the carry-less
//   product (2M-1 bits, each an XOR of at most M partial products), then a constant matrix
//   folds the bits of degree M .. 2M-2 back with x^h mod p(x). About 2 log2(M) XOR levels:
//   one multiplier and a few XOR levels fit one 2.5 ns cycle.
// Latency: combinational. Handshakes: none.
module idn_gf_mul #(
    parameter int unsigned M = 14
) (
    input  logic [M-1:0] a_i,
    input  logic [M-1:0] b_i,
    output logic [M-1:0] p_o
);

  localparam logic [14:0] POLY = idn_codec_pkg::idn_gf_poly(M);
  localparam int unsigned PROD_W = 2 * M - 1;

  if (M < 2 || M > 15) begin : g_check_m
    $fatal(1, "idn_gf_mul: M must be 2..15");
  end

  // x^h mod p(x) for h = 0 .. 2M-2 (elaboration only)
  function automatic logic [M-1:0] xpow_mod(int unsigned h);
    logic [M-1:0] r;
    r = M'(1);
    for (int unsigned i = 0; i < h; i++) begin
      r = {r[M-2:0], 1'b0} ^ (r[M-1] ? POLY[M-1:0] : '0);
    end
    return r;
  endfunction

  logic [PROD_W-1:0] prod;

  // Carry-less product
  always_comb begin
    prod = '0;
    for (int unsigned i = 0; i < M; i++) begin
      for (int unsigned j = 0; j < M; j++) begin
        prod[i+j] ^= a_i[i] & b_i[j];
      end
    end
  end

  // Reduction modulo p(x)
  always_comb begin
    p_o = prod[M-1:0];
    for (int unsigned h = M; h < PROD_W; h++) begin
      p_o ^= prod[h] ? xpow_mod(h) : '0;
    end
  end

endmodule

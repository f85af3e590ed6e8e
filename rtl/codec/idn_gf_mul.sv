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
  function automatic logic [PROD_W-1:0][M-1:0] xpow_tab();
    logic [PROD_W-1:0][M-1:0] tab;
    logic [M-1:0] r;
    r = M'(1);
    for (int unsigned h = 0; h < PROD_W; h++) begin
      tab[h] = r;
      r = {r[M-2:0], 1'b0} ^ (r[M-1] ? POLY[M-1:0] : '0);
    end
    return tab;
  endfunction

  localparam logic [PROD_W-1:0][M-1:0] XPOW = xpow_tab();

  logic [PROD_W-1:0] prod;

  // Carry-less product: row i of the AND array is b shifted by i, gated by a[i]; each
  // product bit is the XOR of its column. Written by rows so that a simulator evaluates
  // M word operations instead of M*M single-bit ones; the AND/XOR array is the same.
  always_comb begin
    prod = '0;
    for (int unsigned i = 0; i < M; i++) begin
      prod ^= {PROD_W{a_i[i]}} & (PROD_W'(b_i) << i);
    end
  end

  // Reduction modulo p(x): bit h of degree M .. 2M-2 adds the constant column x^h mod p(x)
  always_comb begin
    p_o = prod[M-1:0];
    for (int unsigned h = M; h < PROD_W; h++) begin
      p_o ^= {M{prod[h]}} & XPOW[h];
    end
  end

endmodule

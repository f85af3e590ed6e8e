// idn_lane_sec: one sub-LFSR section of the combined encoder / syndrome unit, for the
//   minimal polynomial M(z) of degree <= M, unrolled to P bits per cycle.
// Function: IIR part 1/M(z) (message phase and syndrome mode): from the state (the last M
//   samples of its output x) and a P-bit input block it produces the P-bit output block in
//   one flattened XOR matrix: x = Toeplitz(H) * in + G * state. The output block register
//   holds x; its low M bits are the next state. FIR part M(z) (parity phase): a separate
//   state register (the last M samples of its input) loaded from the IIR state at the last
//   message block; output x_prev[n] = x[n] + sum_j TAP[j-1] x[n-j], input forced to zero
//   when the section is the t-selected top of the parity cascade.
// Latency: IIR output block one cycle after iir_en_i; FIR output combinational.
// Handshakes: none (enables from the cascade control).
module idn_lane_sec #(
    parameter int unsigned P = 64,
    parameter int unsigned M = 14,
    parameter logic [M-1:0] TAP = '0,
    parameter logic [P-1:0] H = '0,
    parameter logic [P*M-1:0] G = '0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // IIR part
    input  logic         iir_en_i,     // process iir_in_i this cycle
    input  logic         iir_first_i,  // first block of a sector: start from the zero state
    input  logic [P-1:0] iir_in_i,
    output logic [P-1:0] iir_q_o,      // output block register; [M-1:0] is the state
    // FIR part
    input  logic         fir_load_i,   // with iir_en_i: last message block, load the FIR state
    input  logic         fir_en_i,     // process fir_in_i this cycle
    input  logic         fir_zero_i,   // t-selected top section: input held at zero
    input  logic [P-1:0] fir_in_i,
    output logic [P-1:0] fir_out_o
);

  if (P < M) begin : g_check
    $error("idn_lane_sec: the block must hold a whole state (P >= M)");
  end

  // Columns of the two matrices (elaboration only). Output bit r sums input samples up to
  // its own, weighted by the impulse response at the lag: row r of the Toeplitz matrix is
  // H << r, so column k holds H[k-r] in bit r for r <= k, which is the bit-reversed H
  // shifted down by P-1-k. Row r of G is G[r*M +: M], so column l holds G[r*M+l] in bit r.
  function automatic logic [P-1:0] h_rev();
    logic [P-1:0] v;
    for (int unsigned i = 0; i < P; i++) begin
      v[P-1-i] = H[i];
    end
    return v;
  endfunction

  function automatic logic [M-1:0][P-1:0] g_cols();
    logic [M-1:0][P-1:0] c;
    logic [P-1:0] col;
    for (int unsigned l = 0; l < M; l++) begin
      for (int unsigned r = 0; r < P; r++) begin
        col[r] = G[r*M+l];
      end
      c[l] = col;
    end
    return c;
  endfunction

  localparam logic [P-1:0] H_REV = h_rev();
  localparam logic [M-1:0][P-1:0] G_COL = g_cols();

  // IIR output block x = Toeplitz(H) * blk + G * st, summed by columns: each input or
  // state bit adds its constant column. The same XOR matrix as one parity per output bit,
  // written so that a simulator evaluates P + M word operations.
  function automatic logic [P-1:0] iir_step(logic [P-1:0] blk, logic [M-1:0] st);
    logic [P-1:0] x;
    x = '0;
    for (int unsigned k = 0; k < P; k++) begin
      x ^= {P{blk[k]}} & (H_REV >> (P - 1 - k));
    end
    for (int unsigned l = 0; l < M; l++) begin
      x ^= {P{st[l]}} & G_COL[l];
    end
    return x;
  endfunction

  logic [M-1:0] iir_state;
  logic [P-1:0] iir_q;
  logic [M-1:0] fir_q;
  logic [P-1:0] fir_x;

  // State s_l = x[n-l] sits in bit l-1 of the previous output block (bit 0 = last sample).
  assign iir_state = iir_first_i ? '0 : iir_q[M-1:0];

  // The matrix is evaluated in the enabled branch of its register: the same logic in front
  // of the register's enable, evaluated by a simulator only in cycles that load it.
  always_ff @(posedge clk_i) begin
    if (iir_en_i) begin
      iir_q <= iir_step(iir_in_i, iir_state);
    end
  end

  assign iir_q_o = iir_q;

  // FIR: extended window {state, block}: bit P+l-1 = x[n-l], bit r = sample P-1-r. Output
  // bit r is window bit r plus tap j-1 times window bit r+j; by columns, the window shifted
  // down by j for every set tap (the bits above the block come from the state).
  assign fir_x   = fir_zero_i ? '0 : fir_in_i;

  always_comb begin
    fir_out_o = fir_x;
    for (int unsigned j = 1; j <= M; j++) begin
      fir_out_o ^= {P{TAP[j-1]}} & ((fir_x >> j) | (P'(fir_q) << (P - j)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (iir_en_i && fir_load_i) begin
      fir_q <= M'(iir_step(iir_in_i, iir_state));
    end else if (fir_en_i) begin
      fir_q <= fir_x[M-1:0];
    end
  end

  // Every register here is datapath with an enable and no reset: the cascade starts each
  // sector from the zero state through iir_first_i and loads the FIR state before use.
  // rst_ni only qualifies the assertion.

`ifndef SYNTHESIS
  // The FIR state is loaded by the message phase or advanced by the parity phase, never both.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(iir_en_i && fir_load_i && fir_en_i));
`endif

endmodule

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

  logic [  M-1:0] iir_state;
  logic [  P-1:0] iir_next;
  logic [  P-1:0] iir_q;
  logic [  M-1:0] fir_q;
  logic [  P-1:0] fir_x;
  logic [P+M-1:0] fir_ext;

  // State s_l = x[n-l] sits in bit l-1 of the previous output block (bit 0 = last sample).
  assign iir_state = iir_first_i ? '0 : iir_q[M-1:0];

  // Output bit r is sample P-1-r. It sums input samples up to its own, weighted by the
  // impulse response at the lag (mask H << r), and the state through row r of G.
  always_comb begin
    for (int r = 0; r < P; r++) begin
      iir_next[r] = ^(iir_in_i & (H << r)) ^ ^(iir_state & G[r*M+:M]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (iir_en_i) begin
      iir_q <= iir_next;
    end
  end

  assign iir_q_o = iir_q;

  // FIR: extended window {state, block}: bit P+l-1 = x[n-l], bit r = sample P-1-r.
  assign fir_x   = fir_zero_i ? '0 : fir_in_i;
  assign fir_ext = {fir_q, fir_x};

  always_comb begin
    for (int r = 0; r < P; r++) begin
      fir_out_o[r] = fir_ext[r] ^ ^(fir_ext[r+1+:M] & TAP);
    end
  end

  always_ff @(posedge clk_i) begin
    if (iir_en_i && fir_load_i) begin
      fir_q <= iir_next[M-1:0];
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

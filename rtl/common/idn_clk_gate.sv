// idn_clk_gate: integrated clock gate wrapper.
// Function: clk_o = clk_i while en_i or test_en_i was high at the preceding low phase of
//   clk_i; glitch-free because the enable only changes while clk_i is low.
//   Simulation: latch transparent while clk_i is low (the usual ICG model).
//   Synthesis with IDN_ASAP7_MACROS: the ASAP7 ICG cell (ICGx1_ASAP7_75t_R).
//   Synthesis without it: a flop on the falling edge of clk_i captures the enable and an
//   AND gate gates the clock, so the default build infers no latch. Timing difference: the
//   enable must settle within half a cycle (by the falling edge) instead of by the next
//   rising edge; the function is the same for an enable launched at a rising edge.
// Latency: an enable set in cycle n gates the clock pulse of cycle n + 1.
// Handshakes: none. test_en_i forces the clock on (scan shift).
module idn_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef SYNTHESIS
`ifdef IDN_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_q;

  always_ff @(negedge clk_i) begin
    en_q <= en_i || test_en_i;
  end

  assign clk_o = clk_i && en_q;
`endif
`else
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;
`endif

endmodule

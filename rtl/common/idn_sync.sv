// idn_sync: multi-flop synchronizer for level signals.
// Function: brings WIDTH independent level signals into the clk_i domain through a chain
//   of STAGES flops (STAGES >= 2). Each bit is synchronized on its own: a multi-bit value
//   crossing here must be Gray coded or held stable until the receiver has settled.
// Latency: STAGES clk_i cycles from a settled input to q_o (plus up to one cycle of
//   sampling uncertainty).
// Handshakes: none. The flops reset to RESET_VALUE.
module idn_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    // Destination clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Asynchronous input, synchronized output
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  if (STAGES < 2) begin : g_check_stages
    $error("idn_sync: STAGES must be at least 2");
  end

  // Synchronizer chain; stage 0 is the metastable flop.
  logic [STAGES-1:0][WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= {STAGES{RESET_VALUE}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = sync_q[STAGES-1];

endmodule

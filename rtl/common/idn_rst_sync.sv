// idn_rst_sync: reset synchronizer.
// Function: asserts rst_no asynchronously when rst_ni falls and releases it synchronously,
//   STAGES rising edges of clk_i after rst_ni has risen (STAGES >= 2), so every flop of the
//   domain leaves reset in the same cycle, away from the clock edge.
// Latency: assertion immediate (combinational); release after STAGES clk_i cycles.
// Handshakes: none. Use one instance per clock domain and distribute rst_no as that
//   domain's rst_ni.
module idn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    // Clock of the domain that receives the reset
    input  logic clk_i,
    // Asynchronous reset request, active low
    input  logic rst_ni,
    // Synchronized reset, active low: asynchronous assertion, synchronous release
    output logic rst_no
);

  if (STAGES < 2) begin : g_check_stages
    $error("idn_rst_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  // The AND with the request makes the assertion level-sensitive: rst_no is low whenever
  // rst_ni is low, also before the first clock edge (a flop clear only acts on an edge in
  // simulation). The release still comes from the last flop only.
  assign rst_no = sync_q[STAGES-1] && rst_ni;

endmodule

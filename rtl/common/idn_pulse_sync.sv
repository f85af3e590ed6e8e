// idn_pulse_sync: toggle-based single-pulse synchronizer between two clock domains.
// Function: a one-cycle src_pulse_i toggles a source flop; the toggle is synchronized into
//   the destination domain, where a change produces a one-cycle dst_pulse_o. The
//   destination toggle is synchronized back, and src_busy_o is high until it has returned.
//   A pulse while src_busy_o is high is not transferred (it is dropped and an assertion
//   fires): the sender must wait for src_busy_o low or merge its events itself.
// Latency: dst_pulse_o 2 to 3 dst_clk_i cycles after src_pulse_i; src_busy_o low again
//   2 to 3 src_clk_i cycles after that.
// Handshakes: src_pulse_i is accepted when src_busy_o is low. Both resets must be asserted
//   together (a one-sided reset can create or lose one pulse).
module idn_pulse_sync #(
    parameter int unsigned STAGES = 2
) (
    // Source domain
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    output logic src_busy_o,
    // Destination domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  logic src_toggle_q;  // flips once per accepted pulse
  logic src_ack_sync;  // destination toggle seen back in the source domain
  logic dst_toggle;  // source toggle synchronized into the destination domain
  logic dst_toggle_q;  // last destination toggle value, for the edge detection

  // Source: toggle on an accepted pulse.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i && !src_busy_o) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  idn_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle)
  );

  // Destination: one pulse per change of the synchronized toggle.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign dst_pulse_o = dst_toggle ^ dst_toggle_q;

  idn_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_toggle_q),
      .q_o   (src_ack_sync)
  );

  assign src_busy_o = src_toggle_q ^ src_ack_sync;

`ifndef SYNTHESIS
  // A pulse during busy would be lost.
  a_no_pulse_when_busy :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) !(src_pulse_i && src_busy_o))
  else $error("idn_pulse_sync: pulse while busy is dropped");
`endif

endmodule

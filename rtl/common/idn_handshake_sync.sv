// idn_handshake_sync: request/acknowledge synchronizer carrying one data word at a time.
// Function: two-phase handshake. A source transfer (src_valid_i && src_ready_o) captures
//   src_data_i into a source register and toggles the request. The request is synchronized
//   into the destination domain; its change captures the (by then stable) source register
//   into a destination register and raises dst_valid_o. The destination transfer toggles the
//   acknowledge, which is synchronized back and frees the source side.
// Latency: dst_valid_o 3 to 4 dst_clk_i cycles after the source transfer; src_ready_o high
//   again 3 to 4 src_clk_i cycles after the destination transfer.
// Handshakes: valid/ready on both sides; one word in flight; src_ready_o and dst_valid_o
//   are registered. Both resets must be asserted together.
module idn_handshake_sync #(
    parameter type         T      = logic,
    parameter int unsigned STAGES = 2
) (
    // Source domain
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_valid_i,
    output logic src_ready_o,
    input  T     src_data_i,
    // Destination domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_valid_o,
    input  logic dst_ready_i,
    output T     dst_data_o
);

  logic src_req_q;  // toggles once per source transfer
  logic src_ack;  // destination acknowledge synchronized into the source domain
  T     src_data_q;  // held from the source transfer until the acknowledge returns
  logic dst_req;  // source request synchronized into the destination domain
  logic dst_req_q;  // request value already taken by the destination register
  logic dst_ack_q;  // toggles once per destination transfer
  logic dst_valid_q;
  T     dst_data_q;
  logic src_xfer;
  logic dst_take;
  logic dst_xfer;

  // ---------------------------------------------------------------------------------------
  // Source domain: ready while no word is in flight (request equals returned acknowledge).
  // ---------------------------------------------------------------------------------------
  assign src_ready_o = (src_req_q == src_ack);
  assign src_xfer    = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_xfer) begin
      src_req_q <= ~src_req_q;
    end
  end

  // The data register changes only while src_ready_o is high, that is while the
  // destination does not sample it.
  always_ff @(posedge src_clk_i) begin
    if (src_xfer) begin
      src_data_q <= src_data_i;
    end
  end

  idn_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  // ---------------------------------------------------------------------------------------
  // Destination domain: a new request is taken when the output register is free.
  // ---------------------------------------------------------------------------------------
  assign dst_take = (dst_req != dst_req_q);
  assign dst_xfer = dst_valid_q && dst_ready_i;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_req_q   <= 1'b0;
      dst_valid_q <= 1'b0;
      dst_ack_q   <= 1'b0;
    end else begin
      if (dst_take) begin
        dst_req_q   <= dst_req;
        dst_valid_q <= 1'b1;
      end else if (dst_xfer) begin
        dst_valid_q <= 1'b0;
      end
      if (dst_xfer) begin
        dst_ack_q <= ~dst_ack_q;
      end
    end
  end

  // src_data_q has been stable for at least STAGES destination cycles when dst_take rises.
  always_ff @(posedge dst_clk_i) begin
    if (dst_take) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  idn_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

`ifndef SYNTHESIS
  // The source may not lower valid or change data before ready.
  a_src_stable :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_valid_i && !src_ready_o |=> src_valid_i && $stable(
      src_data_i
  ));
  a_dst_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ));
  // One word in flight: a new request never arrives while the previous one is unanswered.
  a_dst_no_overrun :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) !(dst_take && dst_valid_q));
`endif

endmodule

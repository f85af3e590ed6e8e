// idn_codec_res: one result merge of the codec.
// Function: round-robin merge of N sources onto one output register. The codec uses one for
//   the sector results (raw and erased shortcuts, clean checks, degree failures, corrected
//   sectors) and one for the lanes' encode done. A result or encode done of a killed slot
//   (its tag was aborted while the job was in the codec) is offered like any other, so that
//   its owner frees the slot or counts the job back. take_o pulses with the slot of the item
//   taken (take_slot_o; T has a field slot), released to the slot tracking. Order between
//   sectors is free (matched by tag and sector downstream).
// Latency: source valid to output valid 1 cycle.
// Handshakes: sources valid/ready (a source keeps its request until taken); output
//   valid/ready from a register; take_o a pulse.
module idn_codec_res #(
    parameter type         T = logic,
    parameter int unsigned N = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Sources
    input  T                   [N-1:0] src_i,
    input  logic               [N-1:0] src_valid_i,
    output logic               [N-1:0] src_ready_o,
    // Output
    output T                           out_o,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    // Slot of the item taken into the output register
    output logic                       take_o,
    output idn_pkg::idn_slot_t         take_slot_o
);

  localparam int unsigned N_W = (N > 1) ? $clog2(N) : 1;

  logic [  N-1:0] gnt;
  logic [N_W-1:0] gnt_idx;
  logic           load;
  T               sel;
  T               out_q;
  logic           out_v_q;

  assign load        = !out_v_q || out_ready_i;
  assign take_o      = load && (gnt != '0);
  assign sel         = src_i[gnt_idx];
  assign take_slot_o = sel.slot;

  idn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_valid_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .ack_i    (load),
      .lock_i   (1'b0)
  );

  assign src_ready_o = load ? gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_v_q <= 1'b0;
    end else if (load) begin
      out_v_q <= take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_o) begin
      out_q <= sel;
    end
  end

  assign out_o       = out_q;
  assign out_valid_o = out_v_q;

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ));
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt));
`endif

endmodule

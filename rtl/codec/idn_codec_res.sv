// idn_codec_res: result merge of the codec.
// Function: round-robin merge of the sector result sources (raw and erased shortcuts,
//   clean checks, degree failures, corrected sectors) onto sec_res_o, and of the lanes'
//   encode done onto enc_done_o, each through one output register. A result or encode
//   done of a killed slot (its tag was aborted while the job was in the codec) is still
//   offered, so that its owner frees the slot or counts the job back; its slot is released
//   to the slot tracking. Order between sectors is free (matched by tag and sector).
// Latency: source valid to output valid 1 cycle.
// Handshakes: sources valid/ready (a source keeps its request until taken); outputs
//   valid/ready from registers; rel_valid_o pulses.
module idn_codec_res #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter int unsigned NS = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Sector result sources
    input  idn_pkg::idn_sec_res_t  [           NS-1:0] src_i,
    input  logic                   [           NS-1:0] src_valid_i,
    output logic                   [           NS-1:0] src_ready_o,
    // Encode done of the lanes
    input  idn_pkg::idn_enc_done_t [CFG.NUM_LANES-1:0] enc_i,
    input  logic                   [CFG.NUM_LANES-1:0] enc_valid_i,
    output logic                   [CFG.NUM_LANES-1:0] enc_ready_o,
    // Outputs
    output idn_pkg::idn_sec_res_t                      sec_res_o,
    output logic                                       sec_res_valid_o,
    input  logic                                       sec_res_ready_i,
    output idn_pkg::idn_enc_done_t                     enc_done_o,
    output logic                                       enc_done_valid_o,
    input  logic                                       enc_done_ready_i,
    // Slot released: 0 sector result, 1 encode done
    output logic                   [              1:0] rel_valid_o,
    output idn_pkg::idn_slot_t     [              1:0] rel_slot_o
);

  localparam int unsigned NL = CFG.NUM_LANES;
  localparam int unsigned NS_W = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned NL_W = (NL > 1) ? $clog2(NL) : 1;

  // ---------------------------------------------------------------------------------------
  // Sector results
  // ---------------------------------------------------------------------------------------
  logic                  [  NS-1:0] res_gnt;
  logic                  [NS_W-1:0] res_idx;
  logic                             res_load;
  logic                             res_take;
  idn_pkg::idn_sec_res_t            res_sel;
  idn_pkg::idn_sec_res_t            res_q;
  logic                             res_v_q;

  assign res_load = !res_v_q || sec_res_ready_i;
  assign res_take = res_load && (res_gnt != '0);
  assign res_sel  = src_i[res_idx];

  idn_rr_arb #(
      .N(NS)
  ) u_res_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_valid_i),
      .gnt_o    (res_gnt),
      .gnt_idx_o(res_idx),
      .ack_i    (res_load),
      .lock_i   (1'b0)
  );

  assign src_ready_o = res_load ? res_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_v_q <= 1'b0;
    end else if (res_load) begin
      res_v_q <= res_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_take) begin
      res_q <= res_sel;
    end
  end

  assign sec_res_o       = res_q;
  assign sec_res_valid_o = res_v_q;
  assign rel_valid_o[0]  = res_take;
  assign rel_slot_o[0]   = res_sel.slot;

  // ---------------------------------------------------------------------------------------
  // Encode done
  // ---------------------------------------------------------------------------------------
  logic                   [  NL-1:0] enc_gnt;
  logic                   [NL_W-1:0] enc_idx;
  logic                              enc_load;
  logic                              enc_take;
  idn_pkg::idn_enc_done_t            enc_sel;
  idn_pkg::idn_enc_done_t            enc_q;
  logic                              enc_v_q;

  assign enc_load = !enc_v_q || enc_done_ready_i;
  assign enc_take = enc_load && (enc_gnt != '0);
  assign enc_sel  = enc_i[enc_idx];

  idn_rr_arb #(
      .N(NL)
  ) u_enc_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (enc_valid_i),
      .gnt_o    (enc_gnt),
      .gnt_idx_o(enc_idx),
      .ack_i    (enc_load),
      .lock_i   (1'b0)
  );

  assign enc_ready_o = enc_load ? enc_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_v_q <= 1'b0;
    end else if (enc_load) begin
      enc_v_q <= enc_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enc_take) begin
      enc_q <= enc_sel;
    end
  end

  assign enc_done_o       = enc_q;
  assign enc_done_valid_o = enc_v_q;
  assign rel_valid_o[1]   = enc_take;
  assign rel_slot_o[1]    = enc_sel.slot;

`ifndef SYNTHESIS
  a_res_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sec_res_valid_o && !sec_res_ready_i |=> sec_res_valid_o && $stable(
      sec_res_o
  ));
  a_enc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enc_done_valid_o && !enc_done_ready_i |=> enc_done_valid_o && $stable(
      enc_done_o
  ));
  a_res_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(res_gnt));
  a_enc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(enc_gnt));
`endif

endmodule

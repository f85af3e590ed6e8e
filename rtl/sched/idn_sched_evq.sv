// idn_sched_evq: event path of the die scheduler to the recovery engine.
// Function: buffers the event pulses of each channel in a FIFO (no back-pressure exists on
//   them), collects the CUT events offered by the dies (round-robin over dies) into a FIFO,
//   and merges all of them round-robin into one valid/ready output. Events of one channel
//   keep their order; CUT events of one die keep their order.
// Latency: 2 cycles from an event pulse (or a CUT take) to rec_ev_valid_o when idle.
// Handshakes: op_ev_valid_i pulses; cut_valid_i/cut_take_o (take in the grant cycle);
//   rec_ev_o valid/ready.
module idn_sched_evq
  import idn_pkg::*;
  import idn_sched_pkg::*;
#(
    parameter idn_cfg_t CFG = IDN_CFG_DATACENTER,
    localparam int unsigned NUM_DIES = CFG.NUM_CH * CFG.DIES_PER_CH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Channel events
    input  idn_op_ev_t [CFG.NUM_CH-1:0] op_ev_i,
    input  logic       [CFG.NUM_CH-1:0] op_ev_valid_i,
    // CUT events of the dies
    input  logic       [  NUM_DIES-1:0] cut_valid_i,
    input  sch_cut_t   [  NUM_DIES-1:0] cut_i,
    output logic       [  NUM_DIES-1:0] cut_take_o,
    // To the recovery engine
    output idn_op_ev_t                  rec_ev_o,
    output logic                        rec_ev_valid_o,
    input  logic                        rec_ev_ready_i
);

  // Per channel: every die can have SCH_INFL tags in flight, each with up to three events
  // (data done, suspended or resumed, done), plus the reset events.
  localparam int unsigned EVQ_DEPTH = 8;
  localparam int unsigned N_SRC = CFG.NUM_CH + 1;
  localparam int unsigned DPC = CFG.DIES_PER_CH;
  localparam int unsigned DW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int unsigned SW = (N_SRC > 1) ? $clog2(N_SRC) : 1;
  localparam int unsigned LDW = (DPC > 1) ? $clog2(DPC) : 1;

  // Die within the channel of every global die (a constant table: no modulo on the index).
  typedef logic [NUM_DIES-1:0][LDW-1:0] die_ld_t;

  function automatic die_ld_t mk_die_ld();
    die_ld_t r;
    for (int d = 0; d < NUM_DIES; d++) r[d] = LDW'(d % DPC);
    return r;
  endfunction

  localparam die_ld_t DIE_LD = mk_die_ld();

  idn_op_ev_t [N_SRC-1:0] src_ev;
  logic [N_SRC-1:0] src_valid, src_pop, src_gnt;
  logic [CFG.NUM_CH-1:0] evq_ready;
  logic [        SW-1:0] src_idx;
  logic                  out_ready;

  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_chq
    logic [$clog2(EVQ_DEPTH+1)-1:0] cnt;
    idn_fifo #(
        .T    (idn_op_ev_t),
        .DEPTH(EVQ_DEPTH)
    ) u_evq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (op_ev_valid_i[c]),
        .in_ready_o (evq_ready[c]),
        .in_data_i  (op_ev_i[c]),
        .out_valid_o(src_valid[c]),
        .out_ready_i(src_pop[c]),
        .out_data_o (src_ev[c]),
        .count_o    (cnt)
    );
    logic unused_cnt;
    assign unused_cnt = ^cnt;
  end

  // ---------------------------------------------------------------------------------------
  // CUT events
  // ---------------------------------------------------------------------------------------
  logic       [NUM_DIES-1:0] cut_gnt;
  logic       [      DW-1:0] cut_idx;
  logic                      cutq_ready;
  idn_op_ev_t                cut_ev;
  logic       [         1:0] cutq_cnt;

  idn_rr_arb #(
      .N(NUM_DIES)
  ) u_cut_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cut_valid_i & {NUM_DIES{cutq_ready}}),
      .gnt_o    (cut_gnt),
      .gnt_idx_o(cut_idx),
      .ack_i    (cut_gnt != '0),
      .lock_i   (1'b0)
  );

  assign cut_take_o = cut_gnt;

  always_comb begin
    cut_ev            = '0;
    cut_ev.ev         = IDN_EV_CUT;
    cut_ev.kind       = cut_i[cut_idx].kind;
    cut_ev.ldie       = IDN_LDIE_W'(DIE_LD[cut_idx]);
    cut_ev.plane_mask = cut_i[cut_idx].plane_mask;
    cut_ev.tag[0]     = cut_i[cut_idx].tag;
    cut_ev.tag[1]     = cut_i[cut_idx].tag;
  end

  idn_fifo #(
      .T    (idn_op_ev_t),
      .DEPTH(2)
  ) u_cutq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cut_gnt != '0),
      .in_ready_o (cutq_ready),
      .in_data_i  (cut_ev),
      .out_valid_o(src_valid[N_SRC-1]),
      .out_ready_i(src_pop[N_SRC-1]),
      .out_data_o (src_ev[N_SRC-1]),
      .count_o    (cutq_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------------------
  logic [1:0] outq_cnt;

  idn_rr_arb #(
      .N(N_SRC)
  ) u_src_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_valid & {N_SRC{out_ready}}),
      .gnt_o    (src_gnt),
      .gnt_idx_o(src_idx),
      .ack_i    (src_gnt != '0),
      .lock_i   (1'b0)
  );

  assign src_pop = src_gnt;

  idn_fifo #(
      .T    (idn_op_ev_t),
      .DEPTH(2)
  ) u_outq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (src_gnt != '0),
      .in_ready_o (out_ready),
      .in_data_i  (src_ev[src_idx]),
      .out_valid_o(rec_ev_valid_o),
      .out_ready_i(rec_ev_ready_i),
      .out_data_o (rec_ev_o),
      .count_o    (outq_cnt)
  );

  logic unused;
  assign unused = ^{cutq_cnt, outq_cnt};

`ifndef SYNTHESIS
  for (genvar c = 0; c < CFG.NUM_CH; c++) begin : g_chk
    // Channel events are pulses: a full queue would lose one.
    a_evq_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) op_ev_valid_i[c] |-> evq_ready[c]);
  end
  a_rec_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_ev_valid_o && !rec_ev_ready_i |=> rec_ev_valid_o && $stable(
      rec_ev_o
  ));
`endif

endmodule

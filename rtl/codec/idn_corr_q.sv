// idn_corr_q: error-word queue of one fold stage in the correction unit.
// Function: holds the error-mask words of each sector (word index and mask, in stream order)
//   until the sector's end marker brings its result. The words of a CORRECTED sector then
//   go to the read-modify-write engine, followed by the marker; the words of any other
//   result are discarded and only the marker goes on, so an uncorrectable sector leaves its
//   slot as it was read. Words sit in an idn_fifo in RAM (QD entries); each marker becomes a
//   sector record (result, word count) in a flop FIFO of SQ_D entries.
// Latency: marker taken to the first word offered 1 cycle (2 when the sector's last words
//   are still in the RAM read stage); then one word per cycle, the marker after the last.
// Handshakes: input word/marker stream valid/ready, the marker taken together with the
//   fold stage's result (in_res_ready_o); output stream valid/ready, the result of a marker
//   on out_res_o while the marker is offered.
module idn_corr_q #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned DW = CFG.AXI_DW
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Word stream of the fold stage: error masks of a sector, then its end marker
    input  logic                                             in_end_i,
    input  idn_pkg::idn_slot_t                               in_slot_i,
    input  logic                  [idn_pkg::IDN_BWORD_W-1:0] in_idx_i,
    input  logic                  [                  DW-1:0] in_mask_i,
    input  logic                                             in_valid_i,
    output logic                                             in_ready_o,
    // Sector result of the fold stage, popped with its end marker
    input  idn_pkg::idn_sec_res_t                            in_res_i,
    input  logic                                             in_res_valid_i,
    output logic                                             in_res_ready_o,
    // Word stream to the read-modify-write engine: released words, then the end marker
    output logic                                             out_end_o,
    output idn_pkg::idn_slot_t                               out_slot_o,
    output logic                  [idn_pkg::IDN_BWORD_W-1:0] out_idx_o,
    output logic                  [                  DW-1:0] out_mask_o,
    output logic                                             out_valid_o,
    input  logic                                             out_ready_i,
    // Result of the marker on the output, taken with it
    output idn_pkg::idn_sec_res_t                            out_res_o,
    input  logic                                             out_res_ready_i
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_corr_q: illegal configuration");
  end

  import idn_pkg::*;

  // Nonzero words of one sector: each holds at least one root of the locator, and a
  // locator searched has a degree of at most t, so at most T_MAX; and at most the words
  // of the largest area.
  function automatic int unsigned max_words(idn_cfg_t c);
    return (c.T_MAX < idn_slot_words(c)) ? c.T_MAX : idn_slot_words(c);
  endfunction

  localparam int unsigned MAXW = max_words(CFG);
  // Two sectors: one complete and waiting for its root count or draining, the next one
  // arriving (the Chien engine starts the next search in the last cycle of the current
  // one, so the next words follow at once).
  localparam int unsigned QD = 2 * MAXW;
  localparam int unsigned SQ_D = 2;  // sector records: results waiting for their words
  localparam int unsigned WCNT_W = $clog2(MAXW + 1);
  localparam int unsigned QCNT_W = $clog2(QD + 1);
  localparam int unsigned SQCNT_W = $clog2(SQ_D + 1);

  // The fold stage may push the first words of the next sector before the end marker of
  // the current one (the marker waits for the root count), never its last word. The queue
  // must hold both without any record to drain, or the stream stalls for good.
  if (QD < 2 * MAXW - 1) begin : g_check_depth
    $fatal(1, "idn_corr_q: queue shallower than two sectors' words");
  end

  typedef struct packed {
    logic [IDN_BWORD_W-1:0] idx;
    logic [DW-1:0]          mask;
  } qw_t;

  typedef struct packed {
    idn_sec_res_t      res;
    logic [WCNT_W-1:0] nw;   // words of the sector in the word queue
  } sq_t;

  // ---------------------------------------------------------------------------------------
  // Input side: words into the word queue, counted in runs of one slot; a marker closes
  // the sector's record with the count of the oldest run when that run is its slot (a
  // sector with no nonzero word has no run)
  // ---------------------------------------------------------------------------------------
  logic                    wq_in_ready;
  logic                    wq_push;
  qw_t                     wq_in;
  logic                    sq_in_ready;
  logic                    sq_push;
  sq_t                     sq_in;
  logic      [ WCNT_W-1:0] run0_cnt_q;  // oldest open run: words of the next marker's sector
  idn_slot_t               run0_slot_q;
  logic      [ WCNT_W-1:0] run1_cnt_q;  // words of the sector after it
  idn_slot_t               run1_slot_q;
  logic                    to_run0;
  logic                    run0_mine;
  logic      [ QCNT_W-1:0] wq_cnt;
  logic      [SQCNT_W-1:0] sq_cnt;
  logic                    wq_out_valid;
  logic                    wq_pop;
  qw_t                     wq_out;

  assign in_ready_o     = in_end_i ? sq_in_ready : wq_in_ready;
  assign wq_push        = in_valid_i && !in_end_i && wq_in_ready;
  assign sq_push        = in_valid_i && in_end_i && sq_in_ready;
  assign in_res_ready_o = sq_push;
  assign wq_in.idx      = in_idx_i;
  assign wq_in.mask     = in_mask_i;
  // A word continues the oldest run (or starts it) unless a second run is open or its
  // slot differs
  assign to_run0        = (run0_cnt_q == '0) || ((run1_cnt_q == '0) && (in_slot_i == run0_slot_q));
  assign run0_mine      = (run0_cnt_q != '0) && (run0_slot_q == in_res_i.slot);
  assign sq_in.res      = in_res_i;
  assign sq_in.nw       = run0_mine ? run0_cnt_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run0_cnt_q <= '0;
      run1_cnt_q <= '0;
    end else if (sq_push && run0_mine) begin
      run0_cnt_q <= run1_cnt_q;
      run1_cnt_q <= '0;
    end else if (wq_push && to_run0) begin
      run0_cnt_q <= run0_cnt_q + WCNT_W'(1);
    end else if (wq_push) begin
      run1_cnt_q <= run1_cnt_q + WCNT_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sq_push && run0_mine) begin
      run0_slot_q <= run1_slot_q;
    end else if (wq_push && to_run0) begin
      run0_slot_q <= in_slot_i;
    end else if (wq_push) begin
      run1_slot_q <= in_slot_i;
    end
  end

  idn_fifo #(
      .T      (qw_t),
      .DEPTH  (QD),
      .USE_RAM(1'b1)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wq_push),
      .in_ready_o (wq_in_ready),
      .in_data_i  (wq_in),
      .out_valid_o(wq_out_valid),
      .out_ready_i(wq_pop),
      .out_data_o (wq_out),
      .count_o    (wq_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Output side: the head record releases or discards its words, then offers its marker
  // ---------------------------------------------------------------------------------------
  logic              sq_valid;
  logic              sq_pop;
  sq_t               sq_out;
  logic [WCNT_W-1:0] done_cnt_q;  // words of the head sector released or discarded
  logic              words_left;
  logic              release_w;

  idn_fifo #(
      .T    (sq_t),
      .DEPTH(SQ_D)
  ) u_sq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sq_push),
      .in_ready_o (sq_in_ready),
      .in_data_i  (sq_in),
      .out_valid_o(sq_valid),
      .out_ready_i(sq_pop),
      .out_data_o (sq_out),
      .count_o    (sq_cnt)
  );

  // Every word of a record was pushed before its marker: the words at the head of the word
  // queue are the head record's (they may still be in the RAM read stage).
  assign words_left  = sq_valid && (done_cnt_q != sq_out.nw);
  assign release_w   = (sq_out.res.res == IDN_SR_CORRECTED);
  assign out_valid_o = sq_valid && (words_left ? (release_w && wq_out_valid) : 1'b1);
  assign out_end_o   = !words_left;
  assign out_slot_o  = sq_out.res.slot;
  // Zero under a marker: the next sector's words may reach the head of the word queue
  // while a marker waits, and the payload must not change before ready.
  assign out_idx_o   = words_left ? wq_out.idx : '0;
  assign out_mask_o  = words_left ? wq_out.mask : '0;
  assign out_res_o   = sq_out.res;
  assign wq_pop      = words_left && wq_out_valid && (release_w ? out_ready_i : 1'b1);
  assign sq_pop      = sq_valid && !words_left && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_cnt_q <= '0;
    end else if (sq_pop) begin
      done_cnt_q <= '0;
    end else if (wq_pop) begin
      done_cnt_q <= done_cnt_q + WCNT_W'(1);
    end
  end

`ifndef SYNTHESIS
  // A sector never has more than MAXW nonzero words: the queue then always has room for
  // the open runs, whatever is still draining
  a_run_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push |-> (32'(to_run0 ? run0_cnt_q : run1_cnt_q) < MAXW));
  // At most two runs are open: a word of a third slot before the oldest run's marker
  a_two_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push && !to_run0 && (run1_cnt_q != '0) |-> (in_slot_i == run1_slot_q));
  a_run1_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push && !to_run0 |-> (in_slot_i != run0_slot_q));
  // A marker that has no run of its own comes before the next sector's words only
  a_marker_no_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_push && !run0_mine |-> (run1_cnt_q == '0));
  a_words_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(wq_cnt) >= 32'(run0_cnt_q) + 32'(run1_cnt_q) +
                   (words_left ? 32'(sq_out.nw - done_cnt_q) : 32'd0));
  // A marker arrives with its result
  a_marker_res :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_push |-> in_res_valid_i);
  a_res_with_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_res_ready_i |-> out_valid_o && out_ready_i && out_end_o);
  a_marker_popped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_ready_i && out_end_o |-> out_res_ready_i);
  // Only the words of a corrected sector leave
  a_release_only_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_end_o |-> (sq_out.res.res == IDN_SR_CORRECTED));
  a_done_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_valid |-> (done_cnt_q <= sq_out.nw));
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      {out_end_o, out_slot_o, out_idx_o, out_mask_o, out_res_o}
  ));
  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(wq_cnt) <= QD) && (32'(sq_cnt) <= SQ_D));
`endif

endmodule

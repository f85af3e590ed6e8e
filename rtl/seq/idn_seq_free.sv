// idn_seq_free: program slot frees of the channel sequencer.
// Function: queues the program slots in walk order as the sector walker pushes them and
//   frees each one (a program free request to the buffer manager) once the PHY adapter has
//   read its last word, or at once when a free-only walk (a program flushed by a channel
//   reset before its data input) pushes it. The walker pushes a slot together with its
//   sector descriptor (fill positions push neither a slot nor a read), and the adapter
//   reads the descriptors in order, so the n-th read report names the n-th slot queued:
//   releases count reports and free-only pushes.
// Latency: a released slot's free request leaves from the queue head in the next cycle.
// Handshakes: slot pushes valid/ready; frees valid/ready (held stable); read reports are
//   pulses in descriptor order.
module idn_seq_free #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       FREE_DEPTH = CFG.PLANES * idn_pkg::idn_spp(CFG)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Slots pushed by the sector walker (fpush_rel_i: a free-only walk, released at once)
    input  idn_pkg::idn_slot_t                             fpush_slot_i,
    input  logic                                           fpush_valid_i,
    output logic                                           fpush_ready_o,
    input  logic                                           fpush_rel_i,
    // Program slot read whole by the PHY adapter (pulse, in descriptor order)
    input  logic                                           txr_valid_i,
    input  idn_pkg::idn_slot_t                             txr_slot_i,
    // Program slot frees
    output idn_pkg::idn_free_req_t                         free_o,
    output logic                                           free_valid_o,
    input  logic                                           free_ready_i,
    // No slot queued
    output logic                                           empty_o,
    // Checks only: walk starts (bus engine and free-only), data input results and confirms
    input  logic                                           fo_start_i,
    input  logic                                           bwk_start_i,
    input  logic                                           wk_start_i,
    input  logic                                           wk_prog_i,
    input  logic                                           wk_busy_i,
    input  logic                                           start_end_i,
    input  logic                                           release_i,
    input  logic                   [idn_pkg::IDN_SECT_W:0] release_cnt_i
);

  import idn_pkg::*;

  localparam int unsigned REL_W = $clog2(FREE_DEPTH + 1);

  idn_slot_t             fq_slot;
  logic                  fq_valid;
  logic      [REL_W-1:0] rel_q;
  logic                  fq_pop;
  logic                  fo_push;
  logic      [REL_W-1:0] fq_cnt;

  // The data input job that sends the data always runs to its confirm (a channel reset
  // waits for it), and the adapter never reads a slot again, so the slot is not needed
  // once its data is in the adapter.
  // A free-only walk runs only after the flush, when every queued slot is released
  // already (every data input ran to its confirm), so the release count stays in order.
  assign fo_push      = fpush_valid_i && fpush_ready_o && fpush_rel_i;

  assign fq_pop       = fq_valid && (rel_q != '0) && free_ready_i;
  assign free_valid_o = fq_valid && (rel_q != '0);
  assign free_o       = '{prog: 1'b1, slot: fq_slot};
  assign empty_o      = (fq_cnt == '0);

  idn_fifo #(
      .T    (idn_slot_t),
      .DEPTH(FREE_DEPTH)
  ) u_freeq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fpush_valid_i),
      .in_ready_o (fpush_ready_o),
      .in_data_i  (fpush_slot_i),
      .out_valid_o(fq_valid),
      .out_ready_i(fq_pop),
      .out_data_o (fq_slot),
      .count_o    (fq_cnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= '0;
    end else begin
      rel_q <= rel_q + REL_W'(txr_valid_i) + REL_W'(fo_push) - REL_W'(fq_pop);
    end
  end

`ifndef SYNTHESIS
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ));
  // A read report names a queued slot that is not yet released.
  a_release_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rel_q) <= 32'(fq_cnt));
  a_rdone_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) txr_valid_i |-> 32'(rel_q) < 32'(fq_cnt));

  // Per slot: read whole by the adapter (or queued by a free-only walk) and not yet freed.
  // A slot is freed only after its data was read or its program was flushed unstarted, and
  // marked once before each free (so no slot of a program is freed twice).
  logic [(1 << IDN_SLOT_W)-1:0] chk_read_q;
  logic                         chk_free_hs;

  assign chk_free_hs = free_valid_o && free_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_read_q <= '0;
    end else begin
      if (txr_valid_i) chk_read_q[txr_slot_i] <= 1'b1;
      if (fo_push) chk_read_q[fpush_slot_i] <= 1'b1;
      if (chk_free_hs) chk_read_q[fq_slot] <= 1'b0;
    end
  end

  a_free_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_free_hs |-> chk_read_q[fq_slot]);
  a_read_once_per_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) txr_valid_i |-> !chk_read_q[txr_slot_i]);
  a_fonly_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fo_push |-> !chk_read_q[fpush_slot_i]);
  a_fonly_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fo_start_i |-> (32'(rel_q) == 32'(fq_cnt)) && !txr_valid_i && !bwk_start_i);
  a_fonly_no_rdone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fo_push |-> !txr_valid_i && (32'(rel_q) == 32'(fq_cnt)));

  // Per data input: slots read and slots confirmed since the walk started. Every slot of a
  // plane has been read when its confirm is issued, and at the end of the data input every
  // slot of the program has been freed or is queued with its release counted.
  logic                  chk_pw_q;
  logic [IDN_SECT_W+1:0] chk_rd_q;
  logic [IDN_SECT_W+1:0] chk_cf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_pw_q <= 1'b0;
      chk_rd_q <= '0;
      chk_cf_q <= '0;
    end else if (wk_start_i && wk_prog_i) begin
      chk_pw_q <= 1'b1;
      chk_rd_q <= '0;
      chk_cf_q <= '0;
    end else begin
      if (start_end_i) chk_pw_q <= 1'b0;
      if (txr_valid_i) chk_rd_q <= chk_rd_q + (IDN_SECT_W + 2)'(1);
      if (release_i) chk_cf_q <= chk_cf_q + (IDN_SECT_W + 2)'(release_cnt_i);
    end
  end

  a_read_before_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_i |-> chk_pw_q && (32'(chk_rd_q) >= 32'(chk_cf_q) + 32'(release_cnt_i)));
  a_data_input_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_end_i && chk_pw_q |-> !wk_busy_i && (32'(rel_q) == 32'(fq_cnt)) &&
      (chk_rd_q == chk_cf_q));
`endif

endmodule

// idn_dma_sgl: scatter-list position lookup of the DMA.
// Function: load_i captures a scatter list (idn_sgl_t); the next cycle the prefix sums of
//   its segment lengths (in 64-byte units, segments after the first zero length count as
//   empty) are registered, and ready_o is high from the cycle after. For a unit offset off_i
//   into the command's host buffer it then gives, combinationally, the segment j holding
//   that unit (cum[j] <= off_i < cum[j+1], eight comparators on the registered sums), the
//   segment's address in units, the offset of the unit inside the segment and the units
//   left in the segment. ok_o is low when off_i lies beyond the list.
// Latency: ready_o 2 cycles after load_i (list register, then sums register); lookup
//   combinational (compare, select, subtract).
// Handshakes: none; the caller loads a new list only when it has finished with the last.
module idn_dma_sgl #(
    // Offsets in 64-byte units: eight segments of at most 64 units.
    parameter int unsigned UNIT_W = 10
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Scatter list
    input  logic                                              load_i,
    input  idn_pkg::idn_sgl_t                                 sgl_i,
    output logic                                              ready_o,
    output idn_pkg::idn_smask_t                               cmd_mask_o,
    // Lookup
    input  logic                [                 UNIT_W-1:0] off_i,
    output logic                                              ok_o,
    output logic                [idn_pkg::IDN_SEG_ADDR_W-1:0] seg_addr_o,
    output logic                [                 UNIT_W-1:0] seg_off_o,
    output logic                [                 UNIT_W-1:0] seg_left_o
);

  localparam int unsigned SEGS = idn_pkg::IDN_SEGS;
  localparam int unsigned JW = $clog2(SEGS + 1);
  localparam int unsigned LEN_MAX = 64;  // longest segment in units (interface chapter)

  typedef logic [UNIT_W-1:0] unit_t;

  // The sums reach SEGS * 64 units.
  if ((1 << UNIT_W) <= SEGS * LEN_MAX) begin : g_width_check
    $fatal(1, "idn_dma_sgl: UNIT_W too narrow for the scatter-list length");
  end

  idn_pkg::idn_sgl_t            sgl_q;
  logic                         loaded_q;
  logic                         ready_q;
  unit_t             [  SEGS:0] cum_d;
  unit_t             [  SEGS:0] cum_q;
  logic              [SEGS-1:0] seg_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
      ready_q  <= 1'b0;
    end else begin
      loaded_q <= load_i;
      if (load_i) begin
        ready_q <= 1'b0;
      end else if (loaded_q) begin
        ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sgl_q <= sgl_i;
    end
  end

  // A segment counts while no earlier segment (nor itself) has length zero.
  assign seg_used[0] = (sgl_q.seg[0].len != '0);
  for (genvar j = 1; j < SEGS; j++) begin : g_used
    assign seg_used[j] = seg_used[j-1] && (sgl_q.seg[j].len != '0);
  end

  // Each prefix sum is an independent sum of up to eight 7-bit lengths (an adder tree).
  always_comb begin
    for (int j = 0; j <= SEGS; j++) begin
      cum_d[j] = '0;
      for (int i = 0; i < j; i++) begin
        cum_d[j] += seg_used[i] ? unit_t'(sgl_q.seg[i].len) : unit_t'(0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (loaded_q) begin
      cum_q <= cum_d;
    end
  end

  assign ready_o    = ready_q;
  assign cmd_mask_o = sgl_q.sect_mask;

  // Segment index: the number of segment ends at or below the offset (the sums are
  // non-decreasing, so the comparisons form a thermometer code).
  logic [SEGS-1:0] past_end;
  logic [  JW-1:0] seg_j;

  always_comb begin
    seg_j = '0;
    for (int j = 0; j < SEGS; j++) begin
      past_end[j] = (off_i >= cum_q[j+1]);
      seg_j       = seg_j + JW'(past_end[j]);
    end
  end

  logic [2:0] seg_sel;
  assign seg_sel    = seg_j[2:0];
  assign ok_o       = (32'(seg_j) < SEGS);
  assign seg_addr_o = sgl_q.seg[seg_sel].addr;
  assign seg_off_o  = off_i - cum_q[seg_sel];
  assign seg_left_o = cum_q[JW'(seg_sel)+JW'(1)] - off_i;

`ifndef SYNTHESIS
  // The sums never decrease, so the segment ends below the offset form a thermometer code.
  logic [SEGS-1:0] cum_up;
  logic [SEGS-1:0] therm_ok;
  always_comb begin
    for (int j = 0; j < SEGS; j++) begin
      cum_up[j]   = cum_q[j+1] >= cum_q[j];
      therm_ok[j] = (j == 0) || !past_end[j] || past_end[j-1];
    end
  end

  a_sums_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> (&cum_up))
  else $error("idn_dma_sgl: prefix sums decrease");
  a_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> (&therm_ok))
  else $error("idn_dma_sgl: segment ends not a thermometer code");
  a_lookup_in_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_q && ok_o |-> (seg_left_o != '0) && (off_i >= cum_q[seg_sel]))
  else $error("idn_dma_sgl: lookup outside its segment");
  a_ready_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i ##1 !load_i |-> !ready_q ##1 ready_q)
  else $error("idn_dma_sgl: ready not two cycles after load");
  a_total_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_q |-> (32'(cum_q[SEGS]) <= SEGS * LEN_MAX))
  else $error("idn_dma_sgl: total length beyond eight full segments");
`endif

endmodule

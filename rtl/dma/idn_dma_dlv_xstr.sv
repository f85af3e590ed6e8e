// idn_dma_dlv_xstr: XOR stream 1 of the DMA delivery path: stream FIFO and its credits.
// Function: a FIFO of two sectors of words (one fills while the other drains) between the
//   write-data generator's copies of accumulating sectors and the XOR engine. A sector
//   reserves its words before it starts (x_take_i: one sector; x_room_o: a sector free); a
//   word leaving to the engine returns one credit, words of pieces that were not issued
//   return at once (x_ret_i, x_ret_n_i). Every pushed word is covered by a credit, so a
//   started sector never waits on the engine. Per delivery entry a count of its words in the
//   FIFO (held_o: words of the entry not yet taken by the engine), so an entry retires only
//   after its words: an accumulate's end (the recovery engine's cancel at its completion,
//   the DMA's poison at the retire) then never overtakes its words in this FIFO.
// Latency: a pushed word is presented the next cycle at the earliest (the FIFO bypasses its
//   RAM when it holds few words), three cycles when it passes through the RAM.
// Handshakes: sw_push_i a push into reserved room (no ready); the engine side valid/ready.
module idn_dma_dlv_xstr #(
    parameter  idn_pkg::idn_cfg_t CFG  = idn_pkg::IDN_CFG_DATACENTER,
    parameter  int unsigned       NDLV = 8,
    localparam int unsigned       WW   = idn_pkg::IDN_BWORD_W,
    localparam int unsigned       DW_  = $clog2(NDLV)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Credits
    input  logic                                  x_take_i,
    input  logic                 [        WW-1:0] x_ret_n_i,
    input  logic                                  x_ret_i,
    output logic                                  x_room_o,
    // Words of accumulating sectors
    input  logic                                  sw_push_i,
    input  idn_pkg::idn_xor_sw_t                  sw_i,
    input  logic                 [CFG.AXI_DW-1:0] sw_data_i,
    input  logic                 [       DW_-1:0] sw_ent_i,
    // Delivery entries with a word in the FIFO (registered)
    output logic                 [      NDLV-1:0] held_o,
    // To the XOR engine (stream 1)
    output idn_pkg::idn_xor_sw_t                  xsw_o,
    output logic                 [CFG.AXI_DW-1:0] xsw_data_o,
    output logic                                  xsw_valid_o,
    input  logic                                  xsw_ready_i
);

  localparam int unsigned XW = idn_pkg::idn_data_words(CFG);  // words per sector
  localparam int unsigned XDEPTH = 2 * XW;
  localparam int unsigned XC_W = $clog2(XDEPTH + 1);

  typedef struct packed {
    idn_pkg::idn_xor_sw_t  sw;
    logic [DW_-1:0]        ent;
    logic [CFG.AXI_DW-1:0] data;
  } xword_t;

  typedef logic [XC_W-1:0] xcnt_t;

  xword_t            xf_in;
  xword_t            xf_out;
  logic              xf_room;
  logic   [XC_W-1:0] xf_cnt;
  logic   [XC_W-1:0] xcred_q;
  logic              xpop;

  assign xf_in.sw   = sw_i;
  assign xf_in.ent  = sw_ent_i;
  assign xf_in.data = sw_data_i;
  assign xpop       = xsw_valid_o && xsw_ready_i;
  assign x_room_o   = (32'(xcred_q) >= XW);

  // Two sectors of stream words (over the platform's flop-memory limit in both
  // configurations): held in the two-port RAM wrapper.
  idn_fifo #(
      .T      (xword_t),
      .DEPTH  (XDEPTH),
      .USE_RAM(1'b1)
  ) u_xfifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sw_push_i),
      .in_ready_o (xf_room),
      .in_data_i  (xf_in),
      .out_valid_o(xsw_valid_o),
      .out_ready_i(xsw_ready_i),
      .out_data_o (xf_out),
      .count_o    (xf_cnt)
  );

  assign xsw_o      = xf_out.sw;
  assign xsw_data_o = xf_out.data;

  // Words per delivery entry in the FIFO: one more at its push, one less when the engine
  // takes it. The flag is registered from the next count, so an entry whose last word
  // leaves in cycle c may retire from c + 1 (its word is then in the engine's input FIFO).
  xcnt_t [NDLV-1:0] hc_q;

  for (genvar i = 0; i < NDLV; i++) begin : g_held
    logic  hpush;
    logic  hpop;
    xcnt_t hc_d;
    assign hpush = sw_push_i && (32'(sw_ent_i) == i);
    assign hpop  = xpop && (32'(xf_out.ent) == i);
    assign hc_d  = hc_q[i] + xcnt_t'(hpush) - xcnt_t'(hpop);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hc_q[i]   <= '0;
        held_o[i] <= 1'b0;
      end else begin
        hc_q[i]   <= hc_d;
        held_o[i] <= (hc_d != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xcred_q <= XC_W'(XDEPTH);
    end else begin
      xcred_q <= XC_W'(32'(xcred_q) - (x_take_i ? XW : 0) + (xpop ? 1 : 0) +
                       (x_ret_i ? 32'(x_ret_n_i) : 0));
    end
  end

`ifndef SYNTHESIS
  function automatic int unsigned held_sum();
    int unsigned n;
    n = 0;
    for (int i = 0; i < NDLV; i++) n += 32'(hc_q[i]);
    return n;
  endfunction

  a_xfifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_push_i |-> xf_room)
  else $error("idn_dma_dlv_xstr: XOR stream word without a reserved place");
  a_xcred_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(xcred_q) + 32'(xf_cnt) <= XDEPTH))
  else $error("idn_dma_dlv_xstr: credits above the FIFO depth");
  a_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_take_i |-> x_room_o)
  else $error("idn_dma_dlv_xstr: a sector reserved without room");
  a_xsw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xsw_valid_o && !xsw_ready_i |=> xsw_valid_o && $stable(
      xsw_o
  ) && $stable(
      xsw_data_o
  ))
  else $error("idn_dma_dlv_xstr: stream word not held");
  // Every word in the FIFO is counted for its entry: a word taken belongs to an entry with
  // a count, and the counts add up to the FIFO fill.
  a_held_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xpop |-> held_o[xf_out.ent])
  else $error("idn_dma_dlv_xstr: stream word of an entry without words in the FIFO");
  a_held_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_sum() == 32'(xf_cnt))
  else $error("idn_dma_dlv_xstr: entry word counts differ from the FIFO fill");
`endif

endmodule

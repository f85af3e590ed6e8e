// idn_fe_tags: tag table of the front end.
// Function: a busy bit per tag (flops), set by the dispatch unit when a descriptor takes
//   the tag and cleared by the completion writer after the completion's write response;
//   a busy count drives busy_o. A second bit per tag is set when the tag's completion write
//   is issued (cplw_i) and cleared with the busy bit: a tag that is busy and has its
//   completion in flight is about to be free. Two RAMs indexed by tag: the command's meta
//   data (ring,
//   completion class, interrupt flag) read by the completion writer, and the scatter list
//   with the sector mask (idn_sgl_t) read by the DMA through the lookup port.
// Latency: meta read data one cycle after meta_rd_en_i; scatter list lookup: sgl_o two
//   cycles after an accepted sgl_tag_i (RAM read, then an output register), in order.
// Handshakes: sgl lookup valid/ready (always ready) with a response pulse and no
//   back-pressure; set and free are pulses.
module idn_fe_tags #(
    parameter  idn_pkg::idn_cfg_t CFG    = idn_pkg::IDN_CFG_DATACENTER,
    localparam int unsigned       META_W = 5
) (
    input logic clk_i,
    input logic rst_ni,
    // Allocation (dispatch)
    input logic set_i,
    input logic set_cmd_i,  // write meta data and scatter list
    input idn_pkg::idn_tag_t set_tag_i,
    input logic [META_W-1:0] set_meta_i,
    input idn_pkg::idn_sgl_t set_sgl_i,
    output logic [CFG.NUM_TAGS-1:0] busy_o,
    output logic [CFG.NUM_TAGS-1:0] cplw_o,
    output logic any_busy_o,
    // Completion write issued (completion writer)
    input logic cplw_i,
    input idn_pkg::idn_tag_t cplw_tag_i,
    // Release (completion writer)
    input logic free_i,
    input idn_pkg::idn_tag_t free_tag_i,
    // Meta read (completion writer)
    input logic meta_rd_en_i,
    input idn_pkg::idn_tag_t meta_rd_tag_i,
    output logic [META_W-1:0] meta_rd_data_o,
    // Scatter list lookup (DMA)
    input idn_pkg::idn_tag_t sgl_tag_i,
    input logic sgl_valid_i,
    output logic sgl_ready_o,
    output idn_pkg::idn_sgl_t sgl_o,
    output logic sgl_valid_o
);

  localparam int unsigned NT = CFG.NUM_TAGS;
  localparam int unsigned TW = $clog2(NT);
  localparam int unsigned SGL_W = $bits(idn_pkg::idn_sgl_t);
  localparam int unsigned CNT_W = $clog2(NT + 1);

  logic [NT-1:0]    busy_q;
  logic [NT-1:0]    cplw_q;
  logic [CNT_W-1:0] busy_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      busy_cnt_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NT; i++) begin
        if (set_i && (32'(set_tag_i[TW-1:0]) == i)) begin
          busy_q[i] <= 1'b1;
        end else if (free_i && (32'(free_tag_i[TW-1:0]) == i)) begin
          busy_q[i] <= 1'b0;
        end
      end
      if (set_i != free_i) begin
        busy_cnt_q <= set_i ? busy_cnt_q + CNT_W'(1) : busy_cnt_q - CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cplw_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NT; i++) begin
        if (free_i && (32'(free_tag_i[TW-1:0]) == i)) begin
          cplw_q[i] <= 1'b0;
        end else if (cplw_i && (32'(cplw_tag_i[TW-1:0]) == i)) begin
          cplw_q[i] <= 1'b1;
        end
      end
    end
  end

  assign busy_o     = busy_q;
  assign cplw_o     = cplw_q;
  assign any_busy_o = (busy_cnt_q != '0);

  idn_ram_tp #(
      .WIDTH(META_W),
      .DEPTH(NT)
  ) u_meta (
      .clk_i    (clk_i),
      .wr_en_i  (set_cmd_i),
      .wr_addr_i(set_tag_i[TW-1:0]),
      .wr_data_i(set_meta_i),
      .rd_en_i  (meta_rd_en_i),
      .rd_addr_i(meta_rd_tag_i[TW-1:0]),
      .rd_data_o(meta_rd_data_o)
  );

  // Scatter list lookup: the RAM read port serves only this port, so it is always ready.
  logic             sgl_rd_q;
  logic [SGL_W-1:0] sgl_ram;

  assign sgl_ready_o = 1'b1;

  idn_ram_tp #(
      .WIDTH(SGL_W),
      .DEPTH(NT)
  ) u_sgl (
      .clk_i    (clk_i),
      .wr_en_i  (set_cmd_i),
      .wr_addr_i(set_tag_i[TW-1:0]),
      .wr_data_i(set_sgl_i),
      .rd_en_i  (sgl_valid_i),
      .rd_addr_i(sgl_tag_i[TW-1:0]),
      .rd_data_o(sgl_ram)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sgl_rd_q    <= 1'b0;
      sgl_valid_o <= 1'b0;
    end else begin
      sgl_rd_q    <= sgl_valid_i;
      sgl_valid_o <= sgl_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sgl_rd_q) begin
      sgl_o <= idn_pkg::idn_sgl_t'(sgl_ram);
    end
  end

  // Tags beyond NUM_TAGS never reach this table; their upper bits are unused.
  logic unused_tag_bits;
  assign unused_tag_bits = ^{set_tag_i, free_tag_i, meta_rd_tag_i, sgl_tag_i, cplw_tag_i};

`ifndef SYNTHESIS
  // Tags stay in range; a tag is taken only when free and released only when busy.
  a_set_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_i |-> 32'(set_tag_i) < NT);
  a_set_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_i |-> !busy_q[set_tag_i[TW-1:0]]);
  a_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_i |-> (32'(free_tag_i) < NT) && busy_q[free_tag_i[TW-1:0]]);
  a_sgl_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sgl_valid_i |-> (32'(sgl_tag_i) < NT) && busy_q[sgl_tag_i[TW-1:0]]);
  a_meta_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    meta_rd_en_i |-> busy_q[meta_rd_tag_i[TW-1:0]]);
  a_cplw_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cplw_i |-> (32'(cplw_tag_i) < NT) && busy_q[cplw_tag_i[TW-1:0]]);
  a_cplw_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cplw_q & ~busy_q) == '0);
  a_cnt_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_cnt_q <= CNT_W'(NT));
`endif

endmodule

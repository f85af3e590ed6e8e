// idn_dma_prog_xfill: parity fill of the DMA program path (XOR context into reserved slots).
// Function: takes the XOR engine's read-out beats of the context read that a parity program's
//   issuer requested (xrd_fire_i) through a two-entry input FIFO. A beat of a sector the
//   program selects waits until the issuer has started that sector (xf_active_i, xf_sect_i,
//   entry xf_sidx_i), then goes to the landing path as a read beat of that sector entry
//   (context {entry, word}, beat 0); the sector's final word pulses xf_done_o. Beats of
//   unselected sectors, and every beat once the issuer has ended the program (xf_end_i:
//   done, aborted or poisoned), are dropped, so the read-out always runs to its last beat. A
//   poisoned beat (the context's only beat) sets xf_poison_o until the next context read.
// Latency: read-out beat to landing beat 1 cycle (FIFO).
// Handshakes: ro valid/ready (ready from state only); beat_o valid/ready, beat_ready_i
//   independent of beat_valid_o; the issuer inputs are levels, xrd_fire_i and xf_end_i pulses.
module idn_dma_prog_xfill #(
    parameter  idn_pkg::idn_cfg_t CFG        = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               mem_rdat_t = logic,
    parameter  int unsigned       NSEC       = 8,
    localparam int unsigned       SW_        = $clog2(NSEC),
    localparam int unsigned       WW         = idn_pkg::IDN_BWORD_W
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Read-out beats of the XOR engine
    input  idn_pkg::idn_xor_ro_t                  ro_i,
    input  logic                 [CFG.AXI_DW-1:0] ro_data_i,
    input  logic                                  ro_valid_i,
    output logic                                  ro_ready_o,
    // Issuer
    input  logic                                  xrd_fire_i,     // context read taken
    input  logic                                  xf_end_i,       // parity program issue ended
    input  logic                                  xf_active_i,    // waiting for sector xf_sect_i
    input  idn_pkg::idn_sect_t                    xf_sect_i,
    input  logic                 [       SW_-1:0] xf_sidx_i,
    input  idn_pkg::idn_smask_t                   mask_i,         // the program's sector mask
    output logic                                  xf_done_o,      // the sector's last word out
    output logic                                  xf_poison_o,    // the context read was poisoned
    output logic                                  xf_pois_set_o,  // poisoned beat taken
    output logic                                  xf_idle_o,      // no context read outstanding
    // To the landing path (as read beats)
    output mem_rdat_t                             beat_o,
    output logic                                  beat_valid_o,
    input  logic                                  beat_ready_i
);

  import idn_pkg::*;

  localparam int unsigned XW = idn_data_words(CFG);  // data words per sector
  localparam int unsigned SPP = idn_spp(CFG);
  localparam int unsigned SPP_W = $clog2(SPP);

  if ((1 << SPP_W) != SPP) begin : g_spp_check
    $fatal(1, "idn_dma_prog_xfill: sectors per plane not a power of two");
  end
  if (SW_ + WW > IDN_MCTX_W) begin : g_ctx_check
    $fatal(1, "idn_dma_prog_xfill: sector entry and word do not fit the read context");
  end

  typedef struct packed {
    idn_xor_ro_t           ro;
    logic [CFG.AXI_DW-1:0] data;
  } rword_t;

  rword_t                   in_w;
  rword_t                   head;
  logic                     head_valid;
  logic                     head_pop;
  logic   [$clog2(2+1)-1:0] unused_in_count;

  assign in_w.ro   = ro_i;
  assign in_w.data = ro_data_i;

  // The engine's read-out FIFO sees a registered ready: no path from the landing path's
  // ready into the context RAM's read issue.
  idn_fifo #(
      .T    (rword_t),
      .DEPTH(2)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ro_valid_i),
      .in_ready_o (ro_ready_o),
      .in_data_i  (in_w),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (unused_in_count)
  );

  // Mask bit of the head's dense sector index p * SPP + i: bit 16p + i.
  logic [IDN_SECT_W-1:0] head_bit;
  logic                  head_sel;
  assign head_bit = IDN_SECT_W'({head.ro.sect[IDN_SECT_W-1:SPP_W], 4'b0}) +
                    IDN_SECT_W'(head.ro.sect[SPP_W-1:0]);
  assign head_sel = mask_i[head_bit];

  logic own_q;  // the issuer still fills from this read-out
  logic act_q;  // a context read is outstanding (until its last beat)
  logic pois_q;
  logic drop;
  logic fill_match;

  assign drop = head_valid && (head.ro.poison || !own_q || !head_sel);
  assign fill_match   = head_valid && !head.ro.poison && own_q && head_sel && xf_active_i &&
                        (xf_sect_i == head.ro.sect);
  assign beat_valid_o = fill_match;
  assign head_pop = drop || (fill_match && beat_ready_i);

  always_comb begin
    beat_o      = '0;
    beat_o.data = head.data;
    beat_o.ctx  = IDN_MCTX_W'({xf_sidx_i, head.ro.word});
    beat_o.last = (32'(head.ro.word) == XW - 1);
  end

  assign xf_done_o     = fill_match && beat_ready_i && (32'(head.ro.word) == XW - 1);
  assign xf_pois_set_o = head_pop && head.ro.poison && own_q;
  assign xf_poison_o   = pois_q;
  assign xf_idle_o     = !act_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q  <= 1'b0;
      act_q  <= 1'b0;
      pois_q <= 1'b0;
    end else begin
      if (xrd_fire_i) begin
        act_q <= 1'b1;
      end else if (head_pop && head.ro.last) begin
        act_q <= 1'b0;
      end
      if (xrd_fire_i) begin
        own_q <= 1'b1;
      end else if (xf_end_i) begin
        own_q <= 1'b0;
      end
      if (xrd_fire_i) begin
        pois_q <= 1'b0;
      end else if (head_pop && head.ro.poison) begin
        pois_q <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("idn_dma_prog_xfill: landing beat not held");
  // The read-out of one context read, counted here: its beats come in context order (word
  // k = sect * XW + word is the k-th beat) and the last is the final word of the context,
  // or the one poisoned beat; no beat comes outside a context read. The landing beats of a
  // filled sector come in word order.
  localparam int unsigned CW = CFG.PLANES * SPP * XW;
  logic [$clog2(CW)-1:0] rk_q;
  logic [        WW-1:0] fw_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rk_q <= '0;
      fw_q <= '0;
    end else begin
      if (xrd_fire_i) begin
        rk_q <= '0;
      end else if (head_pop) begin
        rk_q <= rk_q + 1'b1;
      end
      if (xrd_fire_i) begin
        fw_q <= '0;
      end else if (fill_match && beat_ready_i) begin
        fw_q <= (32'(fw_q) == XW - 1) ? '0 : fw_q + 1'b1;
      end
    end
  end
  a_ro_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && !head.ro.poison |->
      act_q && (32'(head.ro.sect) * XW + 32'(head.ro.word) == 32'(rk_q)) &&
      (head.ro.last == (32'(rk_q) == CW - 1)))
  else $error("idn_dma_prog_xfill: read-out beat out of context order");
  a_ro_poison_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head.ro.poison |-> act_q && (rk_q == '0))
  else $error("idn_dma_prog_xfill: poisoned beat after data beats");
  a_fill_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_match |-> (head.ro.word == fw_q))
  else $error("idn_dma_prog_xfill: a filled sector's words out of order");
  a_poison_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid && head.ro.poison |-> head.ro.last)
  else $error("idn_dma_prog_xfill: poisoned beat that is not the last");
`endif

endmodule

// idn_dma_prog_iss: issuer of the DMA program path (AXI reads of program data).
// Function: serves the program entries in arrival order (order FIFO of the caller): fetches
//   the tag's scatter list, then for each selected sector (increasing index) takes the next
//   slot of the chain (the lookup of the following slot runs while the sector is issued), a
//   free sector entry of the caller, computes the ordinal k of the sector in the command's own
//   mask (popcount below it) and the host offset k * S (raw: k * A(t) rounded up to 64 bytes),
//   and issues one AXI read per scatter segment piece. The read context names the sector entry
//   and the slot word of the request's first beat. A program in error (p_err_i) issues no
//   further piece or sector. lookup_hold_i keeps a new sector (and its lookup) from starting
//   while the caller uses the next-slot lookup port; lookup_busy_o tells it the port is in use.
//   A re-encode entry (reenc) skips the scatter list and the pieces: each sector only takes
//   its slot and a sector entry, which the caller ends at once (no AXI read).
//   XOR: the list's XOR control goes to the caller (sgl_load_o, xctl_o). A sector of an
//   accumulating program (xop 1) takes a sector of stream-0 credit (x_room_i) at its start
//   and returns the words of pieces not issued. A parity program (xop 2) sends the context
//   read (xrd) once the fill is idle (none when in error before it is presented), then per
//   sector waits in I_XF, no AXI read, until the fill wrote it (xf_done_i) or a poison.
// Latency: about 6 cycles per sector and 3 per further piece.
// Handshakes: sgl_o, nxt_* and rd_req_o valid/ready; sgl and lookup responses in order, no
//   ready; sect_start_o, piece_fire_o, seg_stop_o and sect_stop_o pulses to the caller.
module idn_dma_prog_iss #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type mem_req_t = logic,
    parameter int unsigned NPROG = 4,
    parameter int unsigned NSEC = 8,
    localparam int unsigned PW = $clog2(NPROG),
    localparam int unsigned SW_ = $clog2(NSEC),
    localparam int unsigned WB = CFG.AXI_DW / 8
) (
    input logic clk_i,
    input logic rst_ni,
    // Program entries (order FIFO head, entry contents, error flags)
    input logic ord_valid_i,
    input logic [PW-1:0] ord_idx_i,
    output logic ord_pop_o,
    input idn_pkg::idn_prog_fetch_t [NPROG-1:0] p_fetch_i,
    input logic [NPROG-1:0] p_err_i,
    // Scatter-list lookup
    output idn_pkg::idn_tag_t sgl_tag_o,
    output logic sgl_valid_o,
    input logic sgl_ready_i,
    input idn_pkg::idn_sgl_t sgl_i,
    input logic sgl_valid_i,
    // Next-slot lookup, shared with the caller
    output idn_pkg::idn_slot_t nxt_slot_o,
    output logic nxt_valid_o,
    input logic nxt_ready_i,
    input idn_pkg::idn_slot_t nxt_rsp_i,
    input logic nxt_rsp_valid_i,
    input logic lookup_hold_i,
    output logic lookup_busy_o,
    // AXI master read requests
    output mem_req_t rd_req_o,
    output logic rd_req_valid_o,
    input logic rd_req_ready_i,
    // Sector entries of the caller
    input logic [SW_-1:0] s_alloc_i,
    input logic s_alloc_none_i,
    output logic sect_start_o,  // s_alloc_i taken
    output logic sect_stop_o,  // program issue ended
    output logic [PW-1:0] cur_o,  // program being issued
    output idn_pkg::idn_slot_t slot_o,  // with sect_start_o
    output idn_pkg::idn_sect_t sect_o,  // with sect_start_o: dense index p * SPP + i
    output logic [idn_pkg::IDN_BWORD_W-1:0] last_word_o,  // with sect_start_o
    output logic [WB-1:0] tail_mask_o,  // with sect_start_o
    output logic [SW_-1:0] sidx_o,  // sector being issued
    output logic piece_fire_o,
    output logic [idn_pkg::IDN_BWORD_W-1:0] piece_beats_o,  // with piece_fire_o
    output logic last_piece_o,  // with piece_fire_o
    output logic seg_stop_o,  // sector cut by error

    // XOR: control of the program being issued, stream-0 credits, parity fill
    output logic sgl_load_o,  // scatter list (and xctl_o) of cur_o loaded
    output idn_pkg::idn_xor_ctl_t xctl_o,  // with sgl_load_o
    input logic x_room_i,  // one sector of stream-0 credit free
    output logic x_take_o,  // one sector taken (with sect_start_o)
    output logic x_ret_o,  // words of a cut sector returned
    output logic [idn_pkg::IDN_BWORD_W-1:0] x_ret_n_o,  // with x_ret_o
    output logic [idn_pkg::IDN_XCTX_W-1:0] xrd_ctx_o,  // context read of a parity program
    output logic xrd_valid_o,
    input logic xrd_ready_i,
    input logic xf_idle_i,  // no context read of the fill outstanding
    output logic xf_active_o,  // waiting for the fill of sector xf_sect_o, entry sidx_o
    output idn_pkg::idn_sect_t xf_sect_o,
    input logic xf_done_i,  // the fill wrote every word of the sector
    output logic xf_end_o,  // the parity program's issue ended: the fill drops the rest
    input logic xf_poison_i  // the context read was poisoned (level)
);

  import idn_pkg::*;

  localparam int unsigned UW = IDN_SEG_UNIT / WB;  // words per 64-byte unit
  localparam int unsigned UNIT_W = 10;
  localparam int unsigned WW = IDN_BWORD_W;
  localparam int unsigned SPP = idn_spp(CFG);

  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [WW-1:0] word_t;
  typedef logic [PW-1:0] pidx_t;
  typedef logic [SW_-1:0] sidx_t;
  typedef logic [WB-1:0] bmask_t;

  // ---------------------------------------------------------------------------------------
  // Issuer
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    I_IDLE,
    I_SGL_REQ,
    I_SGL_WAIT,
    I_PFX,
    I_SECT,
    I_OFF,
    I_SEG,
    I_ADDR,
    I_REQ,
    I_XRD,  // parity program: read request of the context
    I_XF  // parity program: sector filled from the context
  } iss_e;

  iss_e                            iss_q;
  iss_e                            iss_d;
  pidx_t                           cur_q;
  idn_smask_t                      rem_q;
  idn_slot_t                       slot_q;
  logic                            slot_ok_q;
  logic       [               5:0] k_q;
  unit_t                           off_q;
  unit_t                           units_left_q;
  word_t                           words_left_q;
  word_t                           woff_q;
  sidx_t                           sidx_q;
  logic       [IDN_SEG_ADDR_W-1:0] seg_addr_q;
  unit_t                           seg_off_q;
  unit_t                           piece_units_q;
  // Per-program sizes (raw sectors depend on t); the stride equals the units of a sector
  word_t                           sec_words_q;
  unit_t                           sec_units_q;
  bmask_t                          tail_mask_q;

  idn_tag_t                        cur_tag;
  logic                            cur_raw;
  idn_t_t                          cur_t;
  assign cur_tag = p_fetch_i[cur_q].tag;
  assign cur_raw = p_fetch_i[cur_q].raw;
  assign cur_t   = p_fetch_i[cur_q].t;

  // Re-encode: no scatter list, no offset, no piece; the sector entry ends at its start.
  logic cur_reenc;
  assign cur_reenc = p_fetch_i[cur_q].reenc;

  word_t  size_words;
  unit_t  size_units;
  bmask_t size_tail;

  idn_dma_sec_size #(
      .CFG   (CFG),
      .UNIT_W(UNIT_W)
  ) u_size (
      .raw_i  (cur_raw),
      .t_i    (cur_t),
      .words_o(size_words),
      .units_o(size_units),
      .tail_o (size_tail)
  );

  // Scatter list of the current program
  logic                            sgl_load;
  logic                            sgl_ready;
  idn_smask_t                      cmd_mask;
  logic                            seg_ok;
  logic       [IDN_SEG_ADDR_W-1:0] seg_addr;
  unit_t                           seg_off;
  unit_t                           seg_left;

  assign sgl_load = (iss_q == I_SGL_WAIT) && sgl_valid_i;

  idn_dma_sgl #(
      .UNIT_W(UNIT_W)
  ) u_sgl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (sgl_load),
      .sgl_i     (sgl_i),
      .ready_o   (sgl_ready),
      .cmd_mask_o(cmd_mask),
      .off_i     (off_q),
      .ok_o      (seg_ok),
      .seg_addr_o(seg_addr),
      .seg_off_o (seg_off),
      .seg_left_o(seg_left)
  );

  assign sgl_valid_o = (iss_q == I_SGL_REQ);
  assign sgl_tag_o   = cur_tag;

  // Next selected sector and its ordinal in the command's mask.
  logic       [IDN_SECT_W-1:0] first_sect;
  logic                        rem_empty;
  idn_smask_t                  below_mask;
  logic       [           5:0] k_d;

  idn_lzc #(
      .WIDTH(IDN_SMASK_W)
  ) u_first (
      .in_i   (rem_q),
      .cnt_o  (first_sect),
      .empty_o(rem_empty)
  );

  // Sector indices of the address tag are dense: bit 16p + i of a mask is sector p * SPP + i.
  idn_sect_t sect_dense;
  assign sect_dense = idn_bit_to_sect(SPP, first_sect);

  // XOR control of the program being issued
  logic      [IDN_XCTX_W-1:0] cur_xctx_q;
  logic                       cur_xacc_q;
  logic                       cur_xpar_q;
  idn_sect_t                  xf_sect_q;
  logic                       xf_stop;

  assign below_mask = cmd_mask & ((idn_smask_t'(1) << first_sect) - idn_smask_t'(1));

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_ordinal (
      .in_i (below_mask),
      .cnt_o(k_d)
  );

  logic  sect_start;
  logic  nxt_v_q;
  logic  nxt_wait_q;
  logic  sect_stop;
  logic  piece_fire;
  word_t piece_beats;
  logic  last_piece;

  assign sect_stop = (iss_q == I_SECT) && (rem_empty || p_err_i[cur_q]);
  assign sect_start = (iss_q == I_SECT) && !sect_stop && slot_ok_q && !s_alloc_none_i &&
                      !lookup_hold_i && (x_room_i || !cur_xacc_q);
  assign piece_fire = ((iss_q == I_REQ) && rd_req_ready_i) ||
                      ((iss_q == I_XF) && xf_done_i && !xf_poison_i);
  // A lookup still outstanding from a program stopped by an error must return first, so
  // its response cannot overwrite the next program's head slot.
  assign ord_pop_o = (iss_q == I_IDLE) && ord_valid_i && !nxt_v_q && !nxt_wait_q;

  always_comb begin
    piece_beats = word_t'(32'(piece_units_q) * UW);
    if ((piece_beats > words_left_q) || (iss_q == I_XF)) begin
      piece_beats = words_left_q;
    end
  end
  assign last_piece = (piece_beats == words_left_q);

  always_comb begin
    iss_d = iss_q;
    unique case (iss_q)
      I_IDLE:     if (ord_pop_o) iss_d = p_fetch_i[ord_idx_i].reenc ? I_SECT : I_SGL_REQ;
      I_SGL_REQ:  if (sgl_ready_i) iss_d = I_SGL_WAIT;
      I_SGL_WAIT: if (sgl_valid_i) iss_d = I_PFX;
      // A parity program already in error (aborted, or its fetch cut) reads nothing: it
      // sends no context read, or withdraws one not yet presented (once presented it is
      // held until taken, and the fill drops its beats). The front end releases the
      // context's lock at the program's completion then.
      I_PFX:      if (sgl_ready) iss_d = (cur_xpar_q && !p_err_i[cur_q]) ? I_XRD : I_SECT;
      I_XRD: begin
        if (xrd_valid_o && xrd_ready_i) iss_d = I_SECT;
        else if (p_err_i[cur_q] && !xrd_valid_o) iss_d = I_SECT;
      end
      I_SECT: begin
        if (sect_stop) iss_d = I_IDLE;
        else if (sect_start) iss_d = cur_reenc ? I_SECT : I_OFF;
      end
      I_OFF:      iss_d = cur_xpar_q ? I_XF : I_SEG;
      // A started parity sector is filled whole (the read-out runs to its end) unless the
      // context was poisoned.
      I_XF:       if (xf_done_i || xf_poison_i) iss_d = I_SECT;
      // An error or abort stops the sector between pieces.
      I_SEG:      iss_d = p_err_i[cur_q] ? I_SECT : I_ADDR;
      I_ADDR:     iss_d = p_err_i[cur_q] ? I_SECT : I_REQ;
      I_REQ:      if (rd_req_ready_i) iss_d = last_piece ? I_SECT : I_SEG;
      default:    iss_d = I_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q <= I_IDLE;
    end else begin
      iss_q <= iss_d;
    end
  end

  // Issuer datapath
  always_ff @(posedge clk_i) begin
    if (ord_pop_o) begin
      cur_q <= ord_idx_i;
      rem_q <= p_fetch_i[ord_idx_i].sect_mask;
    end
    if (iss_q == I_PFX) begin
      sec_words_q <= size_words;
      sec_units_q <= size_units;
      tail_mask_q <= size_tail;
    end
    if (sect_start) begin
      k_q    <= k_d;
      sidx_q <= s_alloc_i;
      rem_q  <= rem_q & ~(idn_smask_t'(1) << first_sect);
    end
    if (iss_q == I_OFF) begin
      off_q        <= unit_t'(32'(k_q) * 32'(sec_units_q));
      units_left_q <= sec_units_q;
      words_left_q <= sec_words_q;
      woff_q       <= '0;
    end
    if (iss_q == I_SEG) begin
      seg_addr_q    <= seg_addr;
      seg_off_q     <= seg_off;
      piece_units_q <= (seg_left < units_left_q) ? seg_left : units_left_q;
    end
    if (piece_fire) begin
      off_q        <= off_q + piece_units_q;
      units_left_q <= units_left_q - piece_units_q;
      words_left_q <= words_left_q - piece_beats;
      woff_q       <= woff_q + piece_beats;
    end
  end

  // XOR control of the program being issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_xacc_q <= 1'b0;
      cur_xpar_q <= 1'b0;
    end else if (ord_pop_o) begin
      cur_xacc_q <= 1'b0;
      cur_xpar_q <= 1'b0;
    end else if (sgl_load) begin
      cur_xacc_q <= (sgl_i.xctl.xop == IDN_XOP_ACC);
      cur_xpar_q <= (sgl_i.xctl.xop == IDN_XOP_ONLY);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sgl_load) begin
      cur_xctx_q <= sgl_i.xctl.ctx;
    end
    if (sect_start) begin
      xf_sect_q <= sect_dense;
    end
  end

  assign sgl_load_o  = sgl_load;
  assign xctl_o      = sgl_i.xctl;
  assign x_take_o    = sect_start && cur_xacc_q;
  assign x_ret_o     = seg_stop_o && cur_xacc_q;
  assign x_ret_n_o   = words_left_q;
  assign xrd_ctx_o   = cur_xctx_q;
  assign xrd_valid_o = (iss_q == I_XRD) && xf_idle_i;
  assign xf_active_o = (iss_q == I_XF);
  assign xf_sect_o   = xf_sect_q;
  assign xf_end_o    = sect_stop && cur_xpar_q;
  // A poisoned context read cuts the parity sector being filled.
  assign xf_stop     = (iss_q == I_XF) && xf_poison_i;

  // Read request register (stable while waiting for ready)
  mem_req_t rd_req_q;
  always_ff @(posedge clk_i) begin
    if (iss_q == I_ADDR) begin
      rd_req_q       <= '0;
      rd_req_q.addr  <= {1'b0, seg_addr_q + IDN_SEG_ADDR_W'(seg_off_q), 6'b0};
      rd_req_q.beats <= IDN_MBEATS_W'(piece_beats);
      rd_req_q.ctx   <= IDN_MCTX_W'({sidx_q, woff_q});
    end
  end
  assign rd_req_o       = rd_req_q;
  assign rd_req_valid_o = (iss_q == I_REQ);

  // Chain walk: the slot of the next sector is looked up while this one is issued.
  idn_slot_t nxt_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ok_q  <= 1'b0;
      nxt_v_q    <= 1'b0;
      nxt_wait_q <= 1'b0;
    end else begin
      if (ord_pop_o) begin
        slot_ok_q <= 1'b1;
      end else if (sect_start) begin
        slot_ok_q <= 1'b0;
      end else if (nxt_wait_q && nxt_rsp_valid_i) begin
        slot_ok_q <= 1'b1;
      end
      if (sect_start && ((rem_q & ~(idn_smask_t'(1) << first_sect)) != '0)) begin
        nxt_v_q <= 1'b1;
      end else if (nxt_ready_i) begin
        nxt_v_q <= 1'b0;
      end
      if (nxt_v_q && nxt_ready_i) begin
        nxt_wait_q <= 1'b1;
      end else if (nxt_rsp_valid_i) begin
        nxt_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ord_pop_o) begin
      slot_q <= p_fetch_i[ord_idx_i].head_slot;
    end else if (nxt_wait_q && nxt_rsp_valid_i) begin
      slot_q <= nxt_rsp_i;
    end
    if (sect_start) begin
      nxt_slot_q <= slot_q;
    end
  end

  assign nxt_slot_o    = nxt_slot_q;
  assign nxt_valid_o   = nxt_v_q;

  assign lookup_busy_o = nxt_v_q || nxt_wait_q;
  assign sect_start_o  = sect_start;
  assign sect_stop_o   = sect_stop;
  assign cur_o         = cur_q;
  assign slot_o        = slot_q;
  assign sect_o        = sect_dense;
  assign last_word_o   = sec_words_q - word_t'(1);
  assign tail_mask_o   = tail_mask_q;
  assign sidx_o        = sidx_q;
  assign piece_fire_o  = piece_fire;
  assign piece_beats_o = piece_beats;
  assign last_piece_o  = last_piece;
  assign seg_stop_o    = (((iss_q == I_SEG) || (iss_q == I_ADDR)) && p_err_i[cur_q]) || xf_stop;

`ifndef SYNTHESIS
  a_sgl_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sgl_valid_o && !sgl_ready_i |=> sgl_valid_o && $stable(
      sgl_tag_o
  ))
  else $error("idn_dma_prog_iss: scatter-list request not held");
  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("idn_dma_prog_iss: read request not held");
  a_nxt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_valid_o && !nxt_ready_i |=> nxt_valid_o && $stable(
      nxt_slot_o
  ))
  else $error("idn_dma_prog_iss: lookup not held");
  a_seg_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (iss_q == I_SEG) |-> seg_ok)
  else $error("idn_dma_prog_iss: sector beyond the scatter list");
  a_piece_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> (32'(rd_req_o.beats) * WB <= IDN_AXI_4K) && (rd_req_o.beats != '0))
  else $error("idn_dma_prog_iss: read request length out of range");
  a_sect_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sect_start && !cur_reenc |-> cmd_mask[first_sect])
  else $error("idn_dma_prog_iss: program sector not selected by the command");
  a_reenc_no_axi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_req_valid_o || sgl_valid_o || piece_fire) |-> !cur_reenc)
  else $error("idn_dma_prog_iss: re-encode entry with a scatter-list lookup or AXI read");
  a_reenc_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cur_reenc && (iss_q != I_IDLE) |-> (iss_q == I_SECT))
  else $error("idn_dma_prog_iss: re-encode entry outside the sector state");
  a_xrd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xrd_valid_o && !xrd_ready_i |=> xrd_valid_o && $stable(
      xrd_ctx_o
  ))
  else $error("idn_dma_prog_iss: context read request not held");
  a_x_take_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) x_take_o |-> x_room_i)
  else $error("idn_dma_prog_iss: stream-0 sector started without credit");
  a_xf_no_axi :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_xpar_q |-> !rd_req_valid_o)
  else $error("idn_dma_prog_iss: AXI read issued for a parity program");
  a_hold_no_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_hold_i |-> !sect_start)
  else $error("idn_dma_prog_iss: sector started while the lookup port is held");
`endif

endmodule

// idn_dma_prog: program data fetch of the DMA (host memory to buffer slots, encode jobs).
// Function: each accepted idn_prog_fetch_t takes a program entry (NPROG). The issuer serves
//   entries in arrival order: it fetches the tag's scatter list, then for each selected
//   sector (increasing index) takes the next slot of the chain (the lookup of the following
//   slot runs while the sector is issued), a sector entry (NSEC), computes the ordinal k of
//   the sector in the command's own mask (popcount below it) and the host offset k * S (raw:
//   k * A(t) rounded up to 64 bytes), and issues one AXI read per scatter segment piece.
//   The context of a read names the sector entry and the slot word of its first beat, so
//   returned beats go straight to their slot word (any order across requests). A sector
//   whose words have all landed queues an encode job (raw: counts as done). The program is
//   ready when every sector is encoded: a prog_ready pulse and an IDN_DEV_PROG_READY event.
//   An AXI read error or an abort stops the issue for the tag; after what is outstanding
//   (reads and encode jobs) has returned, IDN_DEV_DRAINED is reported (after IDN_DEV_AXI_ERR
//   for an error).
// Latency: about 6 cycles per sector and 3 per further piece to issue; AXI reads run in
//   parallel up to the master's limit.
// Handshakes: valid/ready on every port; sgl responses and lookups are in order, no ready.
module idn_dma_prog #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type mem_req_t = logic,
    parameter type mem_rdat_t = logic,
    parameter type buf_req_t = logic,
    parameter int unsigned NPROG = 4,
    parameter int unsigned NSEC = 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Program fetches from the scheduler
    input  idn_pkg::idn_prog_fetch_t fetch_i,
    input  logic                     fetch_valid_i,
    output logic                     fetch_ready_o,
    // Scatter-list lookup
    output idn_pkg::idn_tag_t        sgl_tag_o,
    output logic                     sgl_valid_o,
    input  logic                     sgl_ready_i,
    input  idn_pkg::idn_sgl_t        sgl_i,
    input  logic                     sgl_valid_i,
    // Next-slot lookup
    output idn_pkg::idn_slot_t       nxt_slot_o,
    output logic                     nxt_valid_o,
    input  logic                     nxt_ready_i,
    input  idn_pkg::idn_slot_t       nxt_rsp_i,
    input  logic                     nxt_rsp_valid_i,
    // AXI master read client
    output mem_req_t                 rd_req_o,
    output logic                     rd_req_valid_o,
    input  logic                     rd_req_ready_i,
    input  mem_rdat_t                rd_dat_i,
    input  logic                     rd_dat_valid_i,
    output logic                     rd_dat_ready_o,
    // Buffer write port
    output buf_req_t                 bufw_req_o,
    output logic                     bufw_req_valid_o,
    input  logic                     bufw_req_ready_i,
    // Codec
    output idn_pkg::idn_enc_job_t    enc_job_o,
    output logic                     enc_job_valid_o,
    input  logic                     enc_job_ready_i,
    input  idn_pkg::idn_enc_done_t   enc_done_i,
    input  logic                     enc_done_valid_i,
    output logic                     enc_done_ready_o,
    // Program ready pulse to the scheduler, events to the recovery engine
    output idn_pkg::idn_tag_t        prog_ready_tag_o,
    output logic                     prog_ready_valid_o,
    output idn_pkg::idn_dma_ev_t     ev_o,
    output logic                     ev_valid_o,
    input  logic                     ev_ready_i,
    // Abort by tag
    input  logic                     abort_valid_i,
    input  idn_pkg::idn_tag_t        abort_tag_i
);

  import idn_pkg::*;

  // Only the tag of an encode done is used (programs are matched by tag); a read beat's last
  // flag is implied by the word count.
  idn_enc_done_t unused_enc_done;
  logic          unused_rd_last;
  assign unused_enc_done = enc_done_i;
  assign unused_rd_last  = rd_dat_i.last;

  // Status outputs of FIFOs sized so that they never fill or whose count is not needed.
  logic unused_in_ready_o_1;
  logic [$clog2(NPROG + 1)-1:0] unused_count_o_2;
  logic [1:0] unused_count_o_3;

  localparam int unsigned WB = CFG.AXI_DW / 8;  // bytes per word
  localparam int unsigned UW = IDN_SEG_UNIT / WB;  // words per 64-byte unit
  localparam int unsigned LWB = $clog2(WB);
  localparam int unsigned S = CFG.SECTOR_BYTES;
  localparam int unsigned ECC_WORDS = S / WB;
  localparam int unsigned ECC_UNITS = S / IDN_SEG_UNIT;
  localparam int unsigned UNIT_W = 10;
  localparam int unsigned PW = $clog2(NPROG);
  localparam int unsigned SW_ = $clog2(NSEC);
  localparam int unsigned WW = IDN_BWORD_W;
  localparam int unsigned CNT_W = IDN_SECT_W + 1;
  localparam int unsigned AREA_W = 12;

  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [WW-1:0] word_t;
  typedef logic [PW-1:0] pidx_t;
  typedef logic [SW_-1:0] sidx_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [CFG.AXI_DW-1:0] data_t;
  typedef logic [WB-1:0] bmask_t;

  initial begin
    if ((WB > IDN_SEG_UNIT) || (S % IDN_SEG_UNIT != 0)) begin
      $fatal(1, "idn_dma_prog: words wider than 64 bytes or sectors not in 64-byte units");
    end
    if ((NPROG < 2) || (NSEC < 2)) $fatal(1, "idn_dma_prog: at least two entries each");
  end

  // Area of a raw sector A(t) and its derived sizes.
  function automatic logic [AREA_W-1:0] area_bytes(idn_t_t t);
    logic [AREA_W-1:0] par;
    par = AREA_W'((AREA_W'(CFG.GF_M) * AREA_W'(t) + AREA_W'(7)) >> 3);
    return AREA_W'(S + IDN_META_BYTES) + par;
  endfunction

  // Byte strobes of the last word of a raw area: the bytes below A(t) mod WB (all when zero).
  function automatic bmask_t tail_mask(logic [LWB-1:0] a);
    bmask_t m;
    for (int b = 0; b < WB; b++) begin
      m[b] = (a == '0) || (LWB'(b) < a);
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Program entries
  // ---------------------------------------------------------------------------------------
  logic            [NPROG-1:0] p_busy_q;
  idn_prog_fetch_t [NPROG-1:0] p_fetch_q;
  cnt_t            [NPROG-1:0] p_total_q;
  cnt_t            [NPROG-1:0] p_issued_q;
  cnt_t            [NPROG-1:0] p_done_q;
  logic            [NPROG-1:0] p_issue_end_q;
  logic            [NPROG-1:0] p_err_q;
  logic            [NPROG-1:0] p_axi_pend_q;

  logic            [NPROG-1:0] p_free;
  pidx_t                       p_alloc;
  logic                        p_alloc_none;
  logic                        fetch_fire;
  logic            [      5:0] fetch_cnt;

  assign p_free = ~p_busy_q;
  idn_lzc #(
      .WIDTH(NPROG)
  ) u_p_alloc (
      .in_i   (p_free),
      .cnt_o  (p_alloc),
      .empty_o(p_alloc_none)
  );

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_fetch_cnt (
      .in_i (fetch_i.sect_mask),
      .cnt_o(fetch_cnt)
  );

  assign fetch_ready_o = !p_alloc_none;
  assign fetch_fire    = fetch_valid_i && fetch_ready_o;

  // Entries in arrival order for the issuer.
  logic  ord_valid;
  logic  ord_pop;
  pidx_t ord_idx;

  idn_fifo #(
      .T    (pidx_t),
      .DEPTH(NPROG)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fetch_fire),
      .in_ready_o (unused_in_ready_o_1),
      .in_data_i  (p_alloc),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_pop),
      .out_data_o (ord_idx),
      .count_o    (unused_count_o_2)
  );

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
    I_REQ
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
  // Per-program sizes (raw sectors depend on t)
  word_t                           sec_words_q;
  unit_t                           sec_units_q;
  unit_t                           stride_q;
  bmask_t                          tail_mask_q;

  idn_tag_t                        cur_tag;
  logic                            cur_raw;
  idn_t_t                          cur_t;
  assign cur_tag = p_fetch_q[cur_q].tag;
  assign cur_raw = p_fetch_q[cur_q].raw;
  assign cur_t   = p_fetch_q[cur_q].t;

  logic [AREA_W-1:0] raw_area;
  assign raw_area = area_bytes(cur_t);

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

  assign below_mask = cmd_mask & ((idn_smask_t'(1) << first_sect) - idn_smask_t'(1));

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_ordinal (
      .in_i (below_mask),
      .cnt_o(k_d)
  );

  // Sector entries
  logic  [NSEC-1:0] s_busy_q;
  sidx_t            s_alloc;
  logic             s_alloc_none;

  idn_lzc #(
      .WIDTH(NSEC)
  ) u_s_alloc (
      .in_i   (~s_busy_q),
      .cnt_o  (s_alloc),
      .empty_o(s_alloc_none)
  );

  logic  sect_start;
  logic  nxt_v_q;
  logic  nxt_wait_q;
  logic  sect_stop;
  logic  piece_fire;
  word_t piece_beats;
  logic  last_piece;

  assign sect_stop  = (iss_q == I_SECT) && (rem_empty || p_err_q[cur_q]);
  assign sect_start = (iss_q == I_SECT) && !sect_stop && slot_ok_q && !s_alloc_none;
  assign piece_fire = (iss_q == I_REQ) && rd_req_ready_i;
  // A lookup still outstanding from a program stopped by an error must return first, so
  // its response cannot overwrite the next program's head slot.
  assign ord_pop    = (iss_q == I_IDLE) && ord_valid && !nxt_v_q && !nxt_wait_q;

  always_comb begin
    piece_beats = word_t'(32'(piece_units_q) * UW);
    if (piece_beats > words_left_q) begin
      piece_beats = words_left_q;
    end
  end
  assign last_piece = (piece_beats == words_left_q);

  always_comb begin
    iss_d = iss_q;
    unique case (iss_q)
      I_IDLE:     if (ord_pop) iss_d = I_SGL_REQ;
      I_SGL_REQ:  if (sgl_ready_i) iss_d = I_SGL_WAIT;
      I_SGL_WAIT: if (sgl_valid_i) iss_d = I_PFX;
      I_PFX:      if (sgl_ready) iss_d = I_SECT;
      I_SECT: begin
        if (sect_stop) iss_d = I_IDLE;
        else if (sect_start) iss_d = I_OFF;
      end
      I_OFF:      iss_d = I_SEG;
      // An error or abort stops the sector between pieces.
      I_SEG:      iss_d = p_err_q[cur_q] ? I_SECT : I_ADDR;
      I_ADDR:     iss_d = I_REQ;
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
    if (ord_pop) begin
      cur_q <= ord_idx;
      rem_q <= p_fetch_q[ord_idx].sect_mask;
    end
    if (iss_q == I_PFX) begin
      if (cur_raw) begin
        sec_words_q <= word_t'((32'(raw_area) + WB - 1) >> LWB);
        sec_units_q <= unit_t'((32'(raw_area) + IDN_SEG_UNIT - 1) >> 6);
        stride_q <= unit_t'((32'(raw_area) + IDN_SEG_UNIT - 1) >> 6);
        tail_mask_q <= tail_mask(raw_area[LWB-1:0]);
      end else begin
        sec_words_q <= word_t'(ECC_WORDS);
        sec_units_q <= unit_t'(ECC_UNITS);
        stride_q    <= unit_t'(ECC_UNITS);
        tail_mask_q <= '1;
      end
    end
    if (sect_start) begin
      k_q    <= k_d;
      sidx_q <= s_alloc;
      rem_q  <= rem_q & ~(idn_smask_t'(1) << first_sect);
    end
    if (iss_q == I_OFF) begin
      off_q        <= unit_t'(32'(k_q) * 32'(stride_q));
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
      if (ord_pop) begin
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
    if (ord_pop) begin
      slot_q <= p_fetch_q[ord_idx].head_slot;
    end else if (nxt_wait_q && nxt_rsp_valid_i) begin
      slot_q <= nxt_rsp_i;
    end
    if (sect_start) begin
      nxt_slot_q <= slot_q;
    end
  end

  assign nxt_slot_o  = nxt_slot_q;
  assign nxt_valid_o = nxt_v_q;

  // ---------------------------------------------------------------------------------------
  // Sector entries: words requested and landed
  // ---------------------------------------------------------------------------------------
  idn_slot_t [NSEC-1:0] s_slot_q;
  pidx_t     [NSEC-1:0] s_prog_q;
  idn_sect_t [NSEC-1:0] s_sect_q;
  word_t     [NSEC-1:0] s_req_w_q;
  word_t     [NSEC-1:0] s_land_w_q;
  logic      [NSEC-1:0] s_issue_end_q;
  logic      [NSEC-1:0] s_full_q;  // every word of the sector was requested
  logic      [NSEC-1:0] s_err_q;
  logic      [NSEC-1:0] s_landed_q;  // complete, waiting for the encode job register
  word_t     [NSEC-1:0] s_last_w_q;
  bmask_t    [NSEC-1:0] s_tail_q;

  // Read beats through a skid FIFO into the buffer write port.
  typedef struct packed {
    idn_slot_t slot;
    word_t     word;
    sidx_t     sidx;
    logic      err;
    data_t     data;
  } land_t;

  land_t land_in;
  land_t land_out;
  logic  land_valid;
  logic  land_fire;
  sidx_t beat_sidx;
  word_t beat_woff;
  data_t beat_mask;

  assign beat_sidx = sidx_t'(rd_dat_i.ctx[WW+:SW_]);
  assign beat_woff = word_t'(rd_dat_i.ctx[WW-1:0]);

  // The last word of a raw area is padded with zero bytes.
  always_comb begin
    land_in.slot = s_slot_q[beat_sidx];
    land_in.word = beat_woff + word_t'(rd_dat_i.beat);
    land_in.sidx = beat_sidx;
    land_in.err  = rd_dat_i.err;
    beat_mask    = '1;
    if (land_in.word == s_last_w_q[beat_sidx]) begin
      for (int b = 0; b < WB; b++) begin
        beat_mask[8*b+:8] = {8{s_tail_q[beat_sidx][b]}};
      end
    end
    land_in.data = rd_dat_i.data & beat_mask;
  end

  idn_fifo #(
      .T    (land_t),
      .DEPTH(2)
  ) u_land (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_dat_valid_i),
      .in_ready_o (rd_dat_ready_o),
      .in_data_i  (land_in),
      .out_valid_o(land_valid),
      .out_ready_i(bufw_req_ready_i),
      .out_data_o (land_out),
      .count_o    (unused_count_o_3)
  );

  assign bufw_req_valid_o = land_valid;
  assign bufw_req_o.we    = 1'b1;
  assign bufw_req_o.slot  = land_out.slot;
  assign bufw_req_o.word  = land_out.word;
  assign bufw_req_o.wdata = land_out.data;
  assign land_fire        = land_valid && bufw_req_ready_i;

  // Sector completion: one per cycle, lowest index first.
  logic  [NSEC-1:0] s_cmpl;
  sidx_t            cmpl_idx;
  logic             cmpl_none;
  logic             cmpl_discard;
  logic             cmpl_raw;
  pidx_t            cmpl_prog;

  always_comb begin
    for (int i = 0; i < NSEC; i++) begin
      s_cmpl[i] = s_busy_q[i] && s_issue_end_q[i] && !s_landed_q[i]
                  && (s_req_w_q[i] == s_land_w_q[i]);
    end
  end

  idn_lzc #(
      .WIDTH(NSEC)
  ) u_cmpl (
      .in_i   (s_cmpl),
      .cnt_o  (cmpl_idx),
      .empty_o(cmpl_none)
  );

  assign cmpl_prog    = s_prog_q[cmpl_idx];
  assign cmpl_discard = s_err_q[cmpl_idx] || !s_full_q[cmpl_idx] || p_err_q[cmpl_prog];
  assign cmpl_raw     = p_fetch_q[cmpl_prog].raw;

  // Encode job register, loaded from the lowest landed sector.
  logic         [NSEC-1:0] s_ready_enc;
  sidx_t                   enc_idx;
  logic                    enc_none;
  logic                    enc_v_q;
  logic                    enc_load;
  idn_enc_job_t            enc_q;
  pidx_t                   enc_prog;
  idn_tag_t                enc_tag;
  idn_t_t                  enc_t;
  idn_atag_t               enc_atag;

  assign s_ready_enc = s_busy_q & s_landed_q;
  idn_lzc #(
      .WIDTH(NSEC)
  ) u_enc_pick (
      .in_i   (s_ready_enc),
      .cnt_o  (enc_idx),
      .empty_o(enc_none)
  );

  assign enc_load = !enc_none && (!enc_v_q || enc_job_ready_i);
  assign enc_prog = s_prog_q[enc_idx];
  assign enc_tag = p_fetch_q[enc_prog].tag;
  assign enc_t = p_fetch_q[enc_prog].t;
  assign enc_atag = idn_make_atag(
      p_fetch_q[enc_prog].die,
      p_fetch_q[enc_prog].block,
      p_fetch_q[enc_prog].page,
      s_sect_q[enc_idx]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_v_q <= 1'b0;
    end else if (enc_load) begin
      enc_v_q <= 1'b1;
    end else if (enc_job_ready_i) begin
      enc_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enc_load) begin
      enc_q.slot <= s_slot_q[enc_idx];
      enc_q.tag <= enc_tag;
      enc_q.sect <= s_sect_q[enc_idx];
      enc_q.t <= enc_t;
      enc_q.atag <= enc_atag;
    end
  end

  assign enc_job_o       = enc_q;
  assign enc_job_valid_o = enc_v_q;

  // Sector entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_busy_q      <= '0;
      s_issue_end_q <= '0;
      s_landed_q    <= '0;
    end else begin
      if (sect_start) begin
        s_busy_q[s_alloc]      <= 1'b1;
        s_issue_end_q[s_alloc] <= 1'b0;
        s_landed_q[s_alloc]    <= 1'b0;
      end
      if ((piece_fire && last_piece) || ((iss_q == I_SEG) && p_err_q[cur_q])) begin
        s_issue_end_q[sidx_q] <= 1'b1;
      end
      if (!cmpl_none) begin
        if (cmpl_discard || cmpl_raw) begin
          s_busy_q[cmpl_idx] <= 1'b0;
        end else begin
          s_landed_q[cmpl_idx] <= 1'b1;
        end
      end
      if (enc_load) begin
        s_busy_q[enc_idx]   <= 1'b0;
        s_landed_q[enc_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sect_start) begin
      s_slot_q[s_alloc]   <= slot_q;
      s_prog_q[s_alloc]   <= cur_q;
      s_sect_q[s_alloc]   <= first_sect;
      s_req_w_q[s_alloc]  <= '0;
      s_land_w_q[s_alloc] <= '0;
      s_full_q[s_alloc]   <= 1'b0;
      s_err_q[s_alloc]    <= 1'b0;
      s_last_w_q[s_alloc] <= sec_words_q - word_t'(1);
      s_tail_q[s_alloc]   <= tail_mask_q;
    end
    if (piece_fire) begin
      s_req_w_q[sidx_q] <= s_req_w_q[sidx_q] + piece_beats;
      if (last_piece) begin
        s_full_q[sidx_q] <= 1'b1;
      end
    end
    if (land_fire) begin
      s_land_w_q[land_out.sidx] <= s_land_w_q[land_out.sidx] + word_t'(1);
      if (land_out.err) begin
        s_err_q[land_out.sidx] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Program entry state, completion and events
  // ---------------------------------------------------------------------------------------
  logic        [NPROG-1:0] enc_done_hit;
  logic        [NPROG-1:0] abort_hit;
  logic        [NPROG-1:0] p_retire;
  pidx_t                   ret_idx;
  logic                    ret_none;
  pidx_t                   axi_idx;
  logic                    axi_none;
  logic                    ev_v_q;
  idn_dma_ev_t             ev_q;
  logic                    ev_free;
  logic                    ev_axi;
  logic                    ev_ret;
  logic                    land_err_first;
  pidx_t                   land_prog;

  assign land_prog      = s_prog_q[land_out.sidx];
  assign land_err_first = land_fire && land_out.err && !p_err_q[land_prog];

  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      enc_done_hit[p] = enc_done_valid_i && p_busy_q[p] && (p_fetch_q[p].tag == enc_done_i.tag);
      abort_hit[p] = abort_valid_i && p_busy_q[p] && (p_fetch_q[p].tag == abort_tag_i);
      // Retire when nothing is outstanding: every sector issued (or the issue stopped by an
      // error or abort) has landed and been encoded or discarded.
      p_retire[p]     = p_busy_q[p] && p_issue_end_q[p] && !p_axi_pend_q[p]
                        && (p_done_q[p] == p_issued_q[p])
                        && (p_err_q[p] || (p_issued_q[p] == p_total_q[p]));
    end
  end

  assign enc_done_ready_o = 1'b1;

  // A sector that completes without an encode job (raw or discarded) is done at once.
  logic [NPROG-1:0] cmpl_done_hit;
  always_comb begin
    for (int p = 0; p < NPROG; p++) begin
      cmpl_done_hit[p] = !cmpl_none && (cmpl_discard || cmpl_raw) && (cmpl_prog == pidx_t'(p));
    end
  end

  idn_lzc #(
      .WIDTH(NPROG)
  ) u_ret_pick (
      .in_i   (p_retire),
      .cnt_o  (ret_idx),
      .empty_o(ret_none)
  );

  idn_lzc #(
      .WIDTH(NPROG)
  ) u_axi_pick (
      .in_i   (p_axi_pend_q),
      .cnt_o  (axi_idx),
      .empty_o(axi_none)
  );

  // AXI error events go first; a retire waits for its entry's error event.
  assign ev_free = !ev_v_q || ev_ready_i;
  assign ev_axi  = ev_free && !axi_none;
  assign ev_ret  = ev_free && axi_none && !ret_none;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_v_q <= 1'b0;
    end else if (ev_axi || ev_ret) begin
      ev_v_q <= 1'b1;
    end else if (ev_ready_i) begin
      ev_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_axi) begin
      ev_q.ev   <= IDN_DEV_AXI_ERR;
      ev_q.tag  <= p_fetch_q[axi_idx].tag;
      ev_q.sect <= '0;
    end else if (ev_ret) begin
      ev_q.ev   <= p_err_q[ret_idx] ? IDN_DEV_DRAINED : IDN_DEV_PROG_READY;
      ev_q.tag  <= p_fetch_q[ret_idx].tag;
      ev_q.sect <= '0;
    end
  end

  assign ev_o       = ev_q;
  assign ev_valid_o = ev_v_q;

  // The scheduler pulse goes with the PROG_READY event.
  logic     pr_v_q;
  idn_tag_t pr_tag_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pr_v_q <= 1'b0;
    end else begin
      pr_v_q <= ev_ret && !p_err_q[ret_idx];
    end
  end
  always_ff @(posedge clk_i) begin
    if (ev_ret) begin
      pr_tag_q <= p_fetch_q[ret_idx].tag;
    end
  end
  assign prog_ready_tag_o   = pr_tag_q;
  assign prog_ready_valid_o = pr_v_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_busy_q      <= '0;
      p_issue_end_q <= '0;
      p_err_q       <= '0;
      p_axi_pend_q  <= '0;
    end else begin
      if (fetch_fire) begin
        p_busy_q[p_alloc]      <= 1'b1;
        p_issue_end_q[p_alloc] <= 1'b0;
        p_err_q[p_alloc]       <= 1'b0;
        p_axi_pend_q[p_alloc]  <= 1'b0;
      end
      if (sect_stop) begin
        p_issue_end_q[cur_q] <= 1'b1;
      end
      p_err_q <= p_err_q | abort_hit;
      if (land_err_first) begin
        p_err_q[land_prog]      <= 1'b1;
        p_axi_pend_q[land_prog] <= 1'b1;
      end
      if (ev_axi) begin
        p_axi_pend_q[axi_idx] <= 1'b0;
      end
      if (ev_ret) begin
        p_busy_q[ret_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_fire) begin
      p_fetch_q[p_alloc]  <= fetch_i;
      p_total_q[p_alloc]  <= cnt_t'(fetch_cnt);
      p_issued_q[p_alloc] <= '0;
      p_done_q[p_alloc]   <= '0;
    end
    if (sect_start) begin
      p_issued_q[cur_q] <= p_issued_q[cur_q] + cnt_t'(1);
    end
    for (int p = 0; p < NPROG; p++) begin
      if (enc_done_hit[p] || cmpl_done_hit[p]) begin
        p_done_q[p] <= p_done_q[p] + cnt_t'(enc_done_hit[p]) + cnt_t'(cmpl_done_hit[p]);
      end
    end
  end

`ifndef SYNTHESIS
  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fetch_valid_i && !fetch_ready_o |=> fetch_valid_i && $stable(
      fetch_i
  ))
  else $error("idn_dma_prog: program fetch dropped or changed while waiting");
  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("idn_dma_prog: read request not held");
  a_enc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enc_job_valid_o && !enc_job_ready_i |=> enc_job_valid_o && $stable(
      enc_job_o
  ))
  else $error("idn_dma_prog: encode job not held");
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o
  ))
  else $error("idn_dma_prog: event not held");
  a_nxt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nxt_valid_o && !nxt_ready_i |=> nxt_valid_o && $stable(
      nxt_slot_o
  ))
  else $error("idn_dma_prog: lookup not held");
  a_seg_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (iss_q == I_SEG) |-> seg_ok)
  else $error("idn_dma_prog: sector beyond the scatter list");
  a_beat_entry_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_dat_valid_i |-> s_busy_q[beat_sidx])
  else $error("idn_dma_prog: read beat for an idle sector entry");
  a_piece_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> (32'(rd_req_o.beats) * WB <= IDN_AXI_4K) && (rd_req_o.beats != '0))
  else $error("idn_dma_prog: read request length out of range");
  a_enc_done_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_done_valid_i |-> $onehot(
      enc_done_hit
  ))
  else $error("idn_dma_prog: encode done for no program entry");
`endif

endmodule

// idn_dma_dlv: read delivery of the DMA (buffer slots to host memory, slot frees).
// Function: each accepted idn_deliver_t takes a delivery entry (NDLV). The issuer serves
//   entries in arrival order: it fetches the tag's scatter list, computes the sector's
//   ordinal k in the command's mask and its host offset (k * S, raw: k * A(t) rounded up to
//   64 bytes) and issues one AXI write per scatter segment piece, each with a write-data
//   job. The data generator reads the slot words through the buffer read port (credited
//   against its data FIFO) or, for an erased sector, sends all-ones beats without reading;
//   raw sectors write A(t) bytes (strobes cut the last word). When all write responses of
//   an entry are back, its slot is freed and IDN_DEV_DELIVERED reported. A write error
//   reports IDN_DEV_AXI_ERR once for the tag; every entry of the tag (and any accepted
//   later while one is busy) stops issuing, and the last one to retire reports
//   IDN_DEV_DRAINED. An abort does the same without the AXI error event.
// Latency: about 8 cycles plus the scatter-list lookup to issue a sector; one data beat per
//   cycle, buffer read latency hidden by the credits.
// Handshakes: valid/ready on every port; buffer read data and sgl responses without ready.
module idn_dma_dlv #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type mem_req_t = logic,
    parameter type mem_wdat_t = logic,
    parameter type mem_wrsp_t = logic,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    parameter int unsigned NDLV = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Deliveries from the recovery engine
    input  idn_pkg::idn_deliver_t  dlv_i,
    input  logic                   dlv_valid_i,
    output logic                   dlv_ready_o,
    // Scatter-list lookup
    output idn_pkg::idn_tag_t      sgl_tag_o,
    output logic                   sgl_valid_o,
    input  logic                   sgl_ready_i,
    input  idn_pkg::idn_sgl_t      sgl_i,
    input  logic                   sgl_valid_i,
    // AXI master write client
    output mem_req_t               wr_req_o,
    output logic                   wr_req_valid_o,
    input  logic                   wr_req_ready_i,
    output mem_wdat_t              wr_dat_o,
    output logic                   wr_dat_valid_o,
    input  logic                   wr_dat_ready_i,
    input  mem_wrsp_t              wr_rsp_i,
    input  logic                   wr_rsp_valid_i,
    output logic                   wr_rsp_ready_o,
    // Buffer read port
    output buf_req_t               bufr_req_o,
    output logic                   bufr_req_valid_o,
    input  logic                   bufr_req_ready_i,
    input  buf_rsp_t               bufr_rsp_i,
    input  logic                   bufr_rsp_valid_i,
    // Slot frees
    output idn_pkg::idn_free_req_t free_o,
    output logic                   free_valid_o,
    input  logic                   free_ready_i,
    // Events to the recovery engine
    output idn_pkg::idn_dma_ev_t   ev_o,
    output logic                   ev_valid_o,
    input  logic                   ev_ready_i,
    // Abort by tag
    input  logic                   abort_valid_i,
    input  idn_pkg::idn_tag_t      abort_tag_i
);

  import idn_pkg::*;

  // Status outputs of FIFOs sized so that they never fill or whose count is not needed.
  logic unused_in_ready_o_1;
  logic [$clog2(NDLV + 1)-1:0] unused_count_o_2;
  logic [2:0] unused_count_o_3;
  logic unused_in_ready_o_4;
  logic unused_in_ready_o_5;

  localparam int unsigned WB = CFG.AXI_DW / 8;
  localparam int unsigned UW = IDN_SEG_UNIT / WB;
  localparam int unsigned LWB = $clog2(WB);
  localparam int unsigned S = CFG.SECTOR_BYTES;
  localparam int unsigned ECC_WORDS = S / WB;
  localparam int unsigned ECC_UNITS = S / IDN_SEG_UNIT;
  localparam int unsigned UNIT_W = 10;
  localparam int unsigned DW_ = $clog2(NDLV);
  localparam int unsigned WW = IDN_BWORD_W;
  localparam int unsigned PC_W = 5;  // pieces of one sector
  localparam int unsigned AREA_W = 12;
  localparam int unsigned DDEPTH = 6;  // data FIFO: buffer latency + 1 for full rate
  localparam int unsigned DCNT_W = $clog2(DDEPTH + 1);

  typedef logic [UNIT_W-1:0] unit_t;
  typedef logic [WW-1:0] word_t;
  typedef logic [DW_-1:0] didx_t;
  typedef logic [PC_W-1:0] pcnt_t;
  typedef logic [CFG.AXI_DW-1:0] data_t;
  typedef logic [WB-1:0] bmask_t;

  initial begin
    if ((WB > IDN_SEG_UNIT) || (S % IDN_SEG_UNIT != 0)) begin
      $fatal(1, "idn_dma_dlv: words wider than 64 bytes or sectors not in 64-byte units");
    end
    if (NDLV < 2) $fatal(1, "idn_dma_dlv: at least two entries");
  end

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
  // Delivery entries
  // ---------------------------------------------------------------------------------------
  logic         [NDLV-1:0] d_busy_q;
  idn_deliver_t [NDLV-1:0] d_info_q;
  logic         [NDLV-1:0] d_err_q;
  logic         [NDLV-1:0] d_axi_pend_q;
  logic         [NDLV-1:0] d_issue_end_q;
  pcnt_t        [NDLV-1:0] d_pieces_q;
  pcnt_t        [NDLV-1:0] d_rsp_q;

  didx_t                   d_alloc;
  logic                    d_alloc_none;
  logic                    dlv_fire;
  logic         [NDLV-1:0] tag_err_new;  // busy entries of the new delivery's tag in error

  idn_lzc #(
      .WIDTH(NDLV)
  ) u_alloc (
      .in_i   (~d_busy_q),
      .cnt_o  (d_alloc),
      .empty_o(d_alloc_none)
  );

  assign dlv_ready_o = !d_alloc_none;
  assign dlv_fire    = dlv_valid_i && dlv_ready_o;

  always_comb begin
    for (int i = 0; i < NDLV; i++) begin
      tag_err_new[i] = d_busy_q[i] && d_err_q[i] && (d_info_q[i].tag == dlv_i.tag);
    end
  end

  logic  ord_valid;
  logic  ord_pop;
  didx_t ord_idx;

  idn_fifo #(
      .T    (didx_t),
      .DEPTH(NDLV)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dlv_fire),
      .in_ready_o (unused_in_ready_o_1),
      .in_data_i  (d_alloc),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_pop),
      .out_data_o (ord_idx),
      .count_o    (unused_count_o_2)
  );

  // ---------------------------------------------------------------------------------------
  // Issuer
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    D_IDLE,
    D_SGL_REQ,
    D_SGL_WAIT,
    D_PFX,
    D_K,
    D_OFF,
    D_SEG,
    D_ADDR,
    D_REQ
  } iss_e;

  iss_e                              iss_q;
  iss_e                              iss_d;
  didx_t                             cur_q;
  idn_deliver_t                      cur;
  logic         [               5:0] k_q;
  unit_t                             off_q;
  unit_t                             units_left_q;
  word_t                             words_left_q;
  word_t                             woff_q;
  word_t                             sec_words_q;
  unit_t                             sec_units_q;
  unit_t                             stride_q;
  bmask_t                            tail_mask_q;
  logic         [IDN_SEG_ADDR_W-1:0] seg_addr_q;
  unit_t                             seg_off_q;
  unit_t                             piece_units_q;
  word_t                             piece_beats;
  logic                              last_piece;
  logic                              piece_fire;
  logic                              skip;

  assign cur = d_info_q[cur_q];

  logic [AREA_W-1:0] raw_area;
  assign raw_area = area_bytes(cur.t);

  logic                            sgl_load;
  logic                            sgl_ready;
  idn_smask_t                      cmd_mask;
  logic                            seg_ok;
  logic       [IDN_SEG_ADDR_W-1:0] seg_addr;
  unit_t                           seg_off;
  unit_t                           seg_left;
  logic       [               5:0] k_d;

  assign sgl_load = (iss_q == D_SGL_WAIT) && sgl_valid_i;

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

  idn_popcount #(
      .WIDTH(IDN_SMASK_W)
  ) u_ordinal (
      .in_i (cmd_mask & ((idn_smask_t'(1) << cur.sect) - idn_smask_t'(1))),
      .cnt_o(k_d)
  );

  assign sgl_valid_o = (iss_q == D_SGL_REQ);
  assign sgl_tag_o   = cur.tag;
  assign ord_pop     = (iss_q == D_IDLE) && ord_valid;
  assign skip        = d_err_q[cur_q];

  // Write-data jobs, one per write request, in request order.
  typedef struct packed {
    idn_slot_t slot;
    word_t     woff;
    word_t     beats;
    word_t     last_w;  // last word of the area (raw strobes)
    bmask_t    tail;
    logic      erased;
  } wjob_t;

  wjob_t wjob_in;
  wjob_t wjob;
  logic  wjob_ready;
  logic  wjob_valid;
  logic  wjob_pop;

  assign piece_fire = (iss_q == D_REQ) && wr_req_ready_i;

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
      D_IDLE:     if (ord_valid) iss_d = D_SGL_REQ;
      D_SGL_REQ:  if (sgl_ready_i) iss_d = D_SGL_WAIT;
      D_SGL_WAIT: if (sgl_valid_i) iss_d = D_PFX;
      // An entry of a tag in error is not transferred; it only retires.
      D_PFX:      if (skip) iss_d = D_IDLE;
 else if (sgl_ready) iss_d = D_K;
      D_K:        iss_d = D_OFF;
      D_OFF:      iss_d = D_SEG;
      D_SEG:      iss_d = skip ? D_IDLE : D_ADDR;
      D_ADDR:     iss_d = D_REQ;
      D_REQ:      if (wr_req_ready_i) iss_d = last_piece ? D_IDLE : D_SEG;
      default:    iss_d = D_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q <= D_IDLE;
    end else begin
      iss_q <= iss_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ord_pop) begin
      cur_q <= ord_idx;
    end
    if (iss_q == D_PFX) begin
      if (cur.raw) begin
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
    if (iss_q == D_K) begin
      k_q <= k_d;
    end
    if (iss_q == D_OFF) begin
      off_q        <= unit_t'(32'(k_q) * 32'(stride_q));
      units_left_q <= sec_units_q;
      words_left_q <= sec_words_q;
      woff_q       <= '0;
    end
    if (iss_q == D_SEG) begin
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

  mem_req_t wr_req_q;
  always_ff @(posedge clk_i) begin
    if (iss_q == D_ADDR) begin
      wr_req_q       <= '0;
      wr_req_q.addr  <= {1'b0, seg_addr_q + IDN_SEG_ADDR_W'(seg_off_q), 6'b0};
      wr_req_q.beats <= IDN_MBEATS_W'(piece_beats);
      wr_req_q.ctx   <= IDN_MCTX_W'(cur_q);
    end
  end

  // The request goes out only with room for its data job.
  assign wr_req_o       = wr_req_q;
  assign wr_req_valid_o = (iss_q == D_REQ) && wjob_ready;

  always_comb begin
    wjob_in.slot   = cur.slot;
    wjob_in.woff   = woff_q;
    wjob_in.beats  = piece_beats;
    wjob_in.last_w = sec_words_q - word_t'(1);
    wjob_in.tail   = tail_mask_q;
    wjob_in.erased = cur.erased;
  end

  idn_fifo #(
      .T    (wjob_t),
      .DEPTH(4)
  ) u_wjob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (piece_fire && wjob_ready),
      .in_ready_o (wjob_ready),
      .in_data_i  (wjob_in),
      .out_valid_o(wjob_valid),
      .out_ready_i(wjob_pop),
      .out_data_o (wjob),
      .count_o    (unused_count_o_3)
  );

  // ---------------------------------------------------------------------------------------
  // Write data: buffer reads (credited) or all-ones beats
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    bmask_t strb;
    logic   last;
  } side_t;

  typedef struct packed {
    data_t  data;
    bmask_t strb;
    logic   last;
  } beat_t;

  word_t              beat_q;
  word_t              cur_word;
  side_t              side_in;
  side_t              side_out;
  logic               side_valid;
  logic  [DCNT_W-1:0] side_cnt;
  logic  [DCNT_W-1:0] data_cnt;
  logic               credit;
  logic               rd_issue;
  logic               ones_push;
  logic               beat_done;
  beat_t              data_in;
  logic               data_push;
  beat_t              data_out;
  logic               data_valid;

  assign cur_word  = wjob.woff + beat_q;
  assign credit    = (32'(side_cnt) + 32'(data_cnt)) < DDEPTH;
  assign rd_issue  = wjob_valid && !wjob.erased && credit && bufr_req_ready_i;
  // All-ones beats wait until the reads before them have returned, to keep the order.
  assign ones_push = wjob_valid && wjob.erased && credit && (side_cnt == '0);
  assign beat_done = rd_issue || ones_push;
  assign wjob_pop  = beat_done && (beat_q == wjob.beats - word_t'(1));

  always_comb begin
    side_in.last = (beat_q == wjob.beats - word_t'(1));
    side_in.strb = (cur_word == wjob.last_w) ? wjob.tail : '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (wjob_pop) begin
      beat_q <= '0;
    end else if (beat_done) begin
      beat_q <= beat_q + word_t'(1);
    end
  end

  assign bufr_req_valid_o = wjob_valid && !wjob.erased && credit;
  assign bufr_req_o.we    = 1'b0;
  assign bufr_req_o.slot  = wjob.slot;
  assign bufr_req_o.word  = cur_word;
  assign bufr_req_o.wdata = '0;

  idn_fifo #(
      .T    (side_t),
      .DEPTH(DDEPTH)
  ) u_side (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_issue),
      .in_ready_o (unused_in_ready_o_4),
      .in_data_i  (side_in),
      .out_valid_o(side_valid),
      .out_ready_i(bufr_rsp_valid_i),
      .out_data_o (side_out),
      .count_o    (side_cnt)
  );

  always_comb begin
    if (bufr_rsp_valid_i) begin
      data_in.data = data_t'(bufr_rsp_i);
      data_in.strb = side_out.strb;
      data_in.last = side_out.last;
    end else begin
      data_in.data = '1;
      data_in.strb = side_in.strb;
      data_in.last = side_in.last;
    end
  end
  assign data_push = bufr_rsp_valid_i || ones_push;

  idn_fifo #(
      .T    (beat_t),
      .DEPTH(DDEPTH)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_push),
      .in_ready_o (unused_in_ready_o_5),
      .in_data_i  (data_in),
      .out_valid_o(data_valid),
      .out_ready_i(wr_dat_ready_i),
      .out_data_o (data_out),
      .count_o    (data_cnt)
  );

  assign wr_dat_valid_o = data_valid;
  assign wr_dat_o.data  = data_out.data;
  assign wr_dat_o.strb  = data_out.strb;
  assign wr_dat_o.last  = data_out.last;

  // ---------------------------------------------------------------------------------------
  // Write responses, errors, retire
  // ---------------------------------------------------------------------------------------
  didx_t                    rsp_idx;
  logic          [NDLV-1:0] rsp_tag_hit;
  logic          [NDLV-1:0] abort_hit;
  logic                     rsp_err_first;
  logic          [NDLV-1:0] d_retire;
  didx_t                    ret_idx;
  logic                     ret_none;
  didx_t                    axi_idx;
  logic                     axi_none;
  logic                     free_v_q;
  idn_free_req_t            free_q;
  logic                     ev_v_q;
  idn_dma_ev_t              ev_q;
  logic                     out_free;
  logic                     do_axi;
  logic                     do_ret;
  logic          [NDLV-1:0] same_tag_busy;
  logic                     ret_last;

  assign rsp_idx        = didx_t'(wr_rsp_i.ctx);
  assign wr_rsp_ready_o = 1'b1;

  always_comb begin
    for (int i = 0; i < NDLV; i++) begin
      rsp_tag_hit[i] = d_busy_q[i] && (d_info_q[i].tag == d_info_q[rsp_idx].tag);
      abort_hit[i] = abort_valid_i && d_busy_q[i] && (d_info_q[i].tag == abort_tag_i);
      d_retire[i]    = d_busy_q[i] && d_issue_end_q[i] && !d_axi_pend_q[i]
                       && (d_rsp_q[i] == d_pieces_q[i]);
    end
  end
  // The first error of a tag: no busy entry of the tag is in error yet.
  assign rsp_err_first = wr_rsp_valid_i && wr_rsp_i.err && ((rsp_tag_hit & d_err_q) == '0);

  idn_lzc #(
      .WIDTH(NDLV)
  ) u_ret_pick (
      .in_i   (d_retire),
      .cnt_o  (ret_idx),
      .empty_o(ret_none)
  );

  idn_lzc #(
      .WIDTH(NDLV)
  ) u_axi_pick (
      .in_i   (d_axi_pend_q),
      .cnt_o  (axi_idx),
      .empty_o(axi_none)
  );

  always_comb begin
    for (int i = 0; i < NDLV; i++) begin
      same_tag_busy[i] = d_busy_q[i] && (didx_t'(i) != ret_idx)
                         && (d_info_q[i].tag == d_info_q[ret_idx].tag);
    end
  end
  assign ret_last = (same_tag_busy == '0);

  assign out_free = (!free_v_q || free_ready_i) && (!ev_v_q || ev_ready_i);
  assign do_axi   = out_free && !axi_none;
  assign do_ret   = out_free && axi_none && !ret_none;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_v_q <= 1'b0;
      ev_v_q   <= 1'b0;
    end else begin
      if (do_ret) begin
        free_v_q <= 1'b1;
      end else if (free_ready_i) begin
        free_v_q <= 1'b0;
      end
      if (do_axi || (do_ret && (!d_err_q[ret_idx] || ret_last))) begin
        ev_v_q <= 1'b1;
      end else if (ev_ready_i) begin
        ev_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_ret) begin
      free_q.slot <= d_info_q[ret_idx].slot;
      free_q.prog <= 1'b0;
    end
    if (do_axi) begin
      ev_q.ev   <= IDN_DEV_AXI_ERR;
      ev_q.tag  <= d_info_q[axi_idx].tag;
      ev_q.sect <= d_info_q[axi_idx].sect;
    end else if (do_ret) begin
      ev_q.ev   <= d_err_q[ret_idx] ? IDN_DEV_DRAINED : IDN_DEV_DELIVERED;
      ev_q.tag  <= d_info_q[ret_idx].tag;
      ev_q.sect <= d_info_q[ret_idx].sect;
    end
  end

  assign free_o       = free_q;
  assign free_valid_o = free_v_q;
  assign ev_o         = ev_q;
  assign ev_valid_o   = ev_v_q;

  // Entry state
  logic issue_end;
  assign issue_end = ((iss_q == D_REQ) && piece_fire && last_piece)
                     || ((iss_q == D_PFX) && skip) || ((iss_q == D_SEG) && skip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_busy_q      <= '0;
      d_err_q       <= '0;
      d_axi_pend_q  <= '0;
      d_issue_end_q <= '0;
    end else begin
      if (dlv_fire) begin
        d_busy_q[d_alloc]      <= 1'b1;
        d_err_q[d_alloc]       <= (tag_err_new != '0);
        d_axi_pend_q[d_alloc]  <= 1'b0;
        d_issue_end_q[d_alloc] <= 1'b0;
      end
      if (issue_end) begin
        d_issue_end_q[cur_q] <= 1'b1;
      end
      d_err_q <= d_err_q | abort_hit | (rsp_err_first ? rsp_tag_hit : '0)
                 | ((dlv_fire && (tag_err_new != '0)) ? (NDLV'(1) << d_alloc) : '0);
      if (rsp_err_first) begin
        d_axi_pend_q[rsp_idx] <= 1'b1;
      end
      if (do_axi) begin
        d_axi_pend_q[axi_idx] <= 1'b0;
      end
      if (do_ret) begin
        d_busy_q[ret_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dlv_fire) begin
      d_info_q[d_alloc]   <= dlv_i;
      d_pieces_q[d_alloc] <= '0;
      d_rsp_q[d_alloc]    <= '0;
    end
    if (piece_fire) begin
      d_pieces_q[cur_q] <= d_pieces_q[cur_q] + pcnt_t'(1);
    end
    if (wr_rsp_valid_i) begin
      d_rsp_q[rsp_idx] <= d_rsp_q[rsp_idx] + pcnt_t'(1);
    end
  end

`ifndef SYNTHESIS
  a_dlv_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dlv_valid_i && !dlv_ready_o |=> dlv_valid_i && $stable(
      dlv_i
  ))
  else $error("idn_dma_dlv: delivery dropped or changed while waiting");
  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("idn_dma_dlv: write request not held");
  a_wr_dat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_dat_valid_o && !wr_dat_ready_i |=> wr_dat_valid_o && $stable(
      wr_dat_o
  ))
  else $error("idn_dma_dlv: write data not held");
  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ))
  else $error("idn_dma_dlv: free not held");
  a_ev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(
      ev_o
  ))
  else $error("idn_dma_dlv: event not held");
  a_bufr_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bufr_rsp_valid_i |-> side_valid)
  else $error("idn_dma_dlv: buffer read data without a read");
  a_seg_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (iss_q == D_SEG) && !skip |-> seg_ok)
  else $error("idn_dma_dlv: sector beyond the scatter list");
  a_rsp_entry_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsp_valid_i |-> d_busy_q[rsp_idx] && (d_rsp_q[rsp_idx] != d_pieces_q[rsp_idx]))
  else $error("idn_dma_dlv: write response for no outstanding request");
  a_pieces_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) piece_fire |-> d_pieces_q[cur_q] != '1)
  else $error("idn_dma_dlv: too many pieces for one sector");
`endif

endmodule

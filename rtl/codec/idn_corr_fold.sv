// idn_corr_fold: fold stage of one Chien engine in the correction unit.
// Function: takes the engine's backward block stream (block B-1 first, block 0 last, pad
//   byte count z on every block) and re-aligns it to area-aligned chunks of LANE_W bits:
//   chunk c (area bytes c*PB ..) is a byte funnel by z of blocks c and c+1. Chunks build
//   buffer-word error masks, complete when the word's lowest chunk arrives; a word
//   with a nonzero mask is queued for the read-modify-write engine. The CRC-32 of the error
//   pattern over bytes 0..S+3 is folded backwards, Q <- ZINV Q + K e_c, and aligned at the
//   end, crc_lin = F Q. The error bits of the stored address tag and CRC fields are kept.
//   After the root count arrives the checks give the sector result, queued behind the
//   sector's last word as an end marker on the word stream.
// Latency: block accepted to its word in the output FIFO 2 cycles; last block accepted to
//   the end marker 4 cycles when the root count is there. No bubble between sectors.
// Handshakes: blk, done, word and end streams valid/ready. An end marker on the word
//   stream is always taken together with the head of the end stream.
module idn_corr_fold #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type err_blk_t = logic,
    localparam int unsigned ZB_W = (CFG.LANE_W > 8) ? $clog2(CFG.LANE_W / 8) : 1,
    localparam int unsigned DW = CFG.AXI_DW
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Error blocks of one Chien engine, block B-1 down to block 0
    input  err_blk_t                                                  blk_i,
    input  logic                                                      blk_last_i,
    input  logic                           [                ZB_W-1:0] blk_zb_i,
    input  logic                                                      blk_valid_i,
    output logic                                                      blk_ready_o,
    // Root count and context, after the sector's last block
    input  idn_codec_pkg::idn_chien_done_t                            done_i,
    input  logic                                                      done_valid_i,
    output logic                                                      done_ready_o,
    // Word stream: error masks of buffer words, then the sector's end marker
    output logic                                                      wrd_end_o,
    output idn_pkg::idn_slot_t                                        wrd_slot_o,
    output logic                           [idn_pkg::IDN_BWORD_W-1:0] wrd_idx_o,
    output logic                           [                  DW-1:0] wrd_mask_o,
    output logic                                                      wrd_valid_o,
    input  logic                                                      wrd_ready_i,
    // Sector result, popped with its end marker
    output idn_pkg::idn_sec_res_t                                     end_o,
    output logic                                                      end_valid_o,
    input  logic                                                      end_ready_i
);

  import idn_pkg::*;

  localparam int unsigned P = CFG.LANE_W;
  localparam int unsigned PB = P / 8;  // bytes per chunk
  localparam int unsigned WB = DW / 8;  // bytes per buffer word
  localparam int unsigned CPW = WB / PB;  // chunks per word
  localparam int unsigned CPW_W = (CPW > 1) ? $clog2(CPW) : 1;
  localparam int unsigned NB_W = IDN_EBLK_W;
  localparam int unsigned S = CFG.SECTOR_BYTES;
  localparam int unsigned CRC_BYTES = S + IDN_ATAG_W / 8;  // CRC region: bytes 0 .. S+3
  localparam int unsigned CRC_CHUNKS = (CRC_BYTES + PB - 1) / PB;
  localparam int unsigned CRC_LAST_BYTES = CRC_BYTES - (CRC_CHUNKS - 1) * PB;
  localparam int unsigned META_BITS = 8 * IDN_META_BYTES;
  localparam int unsigned META_C0 = S / PB;  // first chunk of the address tag and CRC
  localparam int unsigned META_CN = IDN_META_BYTES / PB;  // chunks of the two fields
  localparam int unsigned WFIFO_D = 4;
  localparam int unsigned EFIFO_D = 2;
  localparam bit TAB_DC = (CFG.GF_M == 14) && (P == 64) && (S == 1024) && (CFG.T_MAX == 72);
  localparam bit TAB_BOOT = (CFG.GF_M == 13) && (P == 16) && (S == 512) && (CFG.T_MAX == 8);
  localparam bit TAB_2K = (CFG.GF_M == 15) && (P == 64) && (S == 2048) && (CFG.T_MAX == 72);
  localparam logic [P-1:0] CRC_LAST_MASK = P'({(8 * CRC_LAST_BYTES) {1'b1}});

  if (!idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_corr_fold: illegal configuration");
  end
  if (!(TAB_DC || TAB_BOOT || TAB_2K)) begin : g_check_tab
    $fatal(1, "idn_corr_fold: no generated CRC fold table for this configuration");
  end
  if ((P > META_BITS) || (IDN_META_BYTES % PB != 0) || (S % PB != 0)) begin : g_check_meta
    $fatal(1, "idn_corr_fold: the tag and CRC fields must be whole chunks of at most 64 bits");
  end
  if ((CPW < 2) || ((CPW & (CPW - 1)) != 0)) begin : g_check_cpw
    $fatal(1, "idn_corr_fold: a buffer word must hold a power of two of at least two chunks");
  end
  if (idn_slot_words(CFG) > (1 << IDN_BWORD_W)) begin : g_check_words
    $fatal(1, "idn_corr_fold: word index too narrow");
  end

  // ---------------------------------------------------------------------------------------
  // Constant CRC fold matrices (generated, see rtl/codec/gen/gen_chien_tables.py): row r,
  // column k; K columns are the chunk bits (byte i at bits 8i+7:8i), ZINV and F the
  // register bits.
  // ---------------------------------------------------------------------------------------
  function automatic logic [63:0] tab_k(logic [4:0] r);
    if (TAB_DC) return idn_chien_tab_m14_p64_s1024_t72::CRC_K[r];
    if (TAB_2K) return idn_chien_tab_m15_p64_s2048_t72::CRC_K[r];
    return idn_chien_tab_m13_p16_s512_t8::CRC_K[r];
  endfunction

  function automatic logic [63:0] tab_zinv(logic [4:0] r);
    if (TAB_DC) return idn_chien_tab_m14_p64_s1024_t72::CRC_ZINV[r];
    if (TAB_2K) return idn_chien_tab_m15_p64_s2048_t72::CRC_ZINV[r];
    return idn_chien_tab_m13_p16_s512_t8::CRC_ZINV[r];
  endfunction

  function automatic logic [63:0] tab_f(logic [4:0] r);
    if (TAB_DC) return idn_chien_tab_m14_p64_s1024_t72::CRC_F[r];
    if (TAB_2K) return idn_chien_tab_m15_p64_s2048_t72::CRC_F[r];
    return idn_chien_tab_m13_p16_s512_t8::CRC_F[r];
  endfunction

  typedef struct packed {
    logic                   is_end;
    idn_slot_t              slot;
    logic [IDN_BWORD_W-1:0] idx;
    logic [DW-1:0]          mask;
  } wrd_t;

  // ---------------------------------------------------------------------------------------
  // Control: one global advance for the chunk pipeline
  // ---------------------------------------------------------------------------------------
  logic                                 adv;
  logic                                 take;
  logic                                 end_go;
  logic                                 end_busy;
  logic                                 wfifo_in_ready;
  logic                                 efifo_in_ready;
  logic                                 wpush;
  wrd_t                                 wfifo_in;
  wrd_t                                 wfifo_out;
  idn_sec_res_t                         end_res;
  logic         [$clog2(WFIFO_D+1)-1:0] wfifo_cnt;
  logic         [$clog2(EFIFO_D+1)-1:0] efifo_cnt;

  // Stage registers
  logic                                 f1_v_q;
  logic                                 f1_last_q;
  logic         [             NB_W-1:0] f1_c_q;
  idn_slot_t                            f1_slot_q;
  logic         [                P-1:0] f1_chunk_q;
  logic                                 f1_nz_q;
  logic                                 f2_v_q;
  logic                                 f2_last_q;
  logic         [                P-1:0] f2_e_q;
  logic         [                 31:0] q_q;
  logic         [                 31:0] qfin_q;
  logic                                 fin_v_q;
  logic         [                 31:0] crc_lin_q;
  logic                                 crc_v_q;
  logic         [        META_BITS-1:0] meta_q;
  logic         [        META_BITS-1:0] emeta_q;
  idn_slot_t                            eslot_q;  // slot of the sector in the end stage

  // The end stage holds one sector; a second last chunk waits in stage 1 while it is busy.
  assign end_busy     = fin_v_q || crc_v_q;
  // The end marker takes the word FIFO input in a cycle without a word push, so the chunk
  // pipeline never waits for it (a word is pushed at most every CPW chunks).
  assign end_go       = crc_v_q && done_valid_i && wfifo_in_ready && efifo_in_ready && !wpush;
  assign adv          = wfifo_in_ready && !(f1_v_q && f1_last_q && end_busy);
  assign take         = blk_valid_i && adv;
  assign blk_ready_o  = adv;
  assign done_ready_o = end_go;

  // ---------------------------------------------------------------------------------------
  // Stage 0: byte reversal of the block (byte q at bits 8q+7:8q) and the funnel by z:
  // chunk byte i is block byte i+z, or byte i+z-PB of the block above (taken before)
  // ---------------------------------------------------------------------------------------
  logic [  P-1:0] cur_le;
  logic [  P-1:0] prev_le_q;
  logic [2*P-1:0] cat;
  logic [  P-1:0] chunk;

  for (genvar q = 0; q < PB; q++) begin : g_rev
    assign cur_le[8*q+:8] = blk_i.mask[P-1-8*q-:8];
  end
  assign cat   = {prev_le_q, cur_le};
  assign chunk = P'(cat >> {blk_zb_i, 3'b000});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_le_q <= '0;
      f1_v_q    <= 1'b0;
    end else if (adv) begin
      f1_v_q <= take;
      if (take) begin
        prev_le_q <= blk_last_i ? '0 : cur_le;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      f1_last_q  <= blk_last_i;
      f1_c_q     <= blk_i.blk;
      f1_slot_q  <= blk_i.slot;
      f1_chunk_q <= chunk;
      f1_nz_q    <= (chunk != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: word masks (a word is complete at its chunk 0, the last one of it in the
  // backward stream), CRC fold input, stored-field error bits
  // ---------------------------------------------------------------------------------------
  logic [CPW_W-1:0] pos;
  logic             word_done;
  logic [ DW-P-1:0] acc_q;  // chunks 1 .. CPW-1 of the word being built
  logic             acc_nz_q;
  logic [    P-1:0] crc_e;

  assign pos             = f1_c_q[CPW_W-1:0];
  assign word_done       = (pos == '0);
  assign wpush           = adv && f1_v_q && word_done && (acc_nz_q || f1_nz_q);

  // The chunk at position 0 is the last of its word: acc_q holds the higher ones.
  assign wfifo_in.is_end = end_go;
  assign wfifo_in.slot   = end_go ? done_i.ctx.job.slot : f1_slot_q;
  assign wfifo_in.idx    = end_go ? '0 : IDN_BWORD_W'(f1_c_q >> CPW_W);
  assign wfifo_in.mask   = end_go ? '0 : {acc_q, f1_chunk_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else if (adv && f1_v_q) begin
      for (int unsigned k = 1; k < CPW; k++) begin
        if (word_done) begin
          acc_q[(k-1)*P+:P] <= '0;
        end else if (pos == CPW_W'(k)) begin
          acc_q[(k-1)*P+:P] <= f1_chunk_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_nz_q <= 1'b0;
    end else if (adv && f1_v_q) begin
      acc_nz_q <= !word_done && (acc_nz_q || f1_nz_q);
    end
  end

  // Only bytes 0 .. S+3 enter the CRC: the chunk holding byte S+3 is cut after it.
  always_comb begin
    if (f1_c_q < NB_W'(CRC_CHUNKS - 1)) begin
      crc_e = f1_chunk_q;
    end else if (f1_c_q == NB_W'(CRC_CHUNKS - 1)) begin
      crc_e = f1_chunk_q & CRC_LAST_MASK;
    end else begin
      crc_e = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_v_q <= 1'b0;
    end else if (adv) begin
      f2_v_q <= f1_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && f1_v_q) begin
      f2_last_q <= f1_last_q;
      f2_e_q    <= crc_e;
      for (int unsigned u = 0; u < META_CN; u++) begin
        if (f1_c_q == NB_W'(META_C0 + u)) begin
          meta_q[u*P+:P] <= f1_chunk_q;
        end
      end
      // The stored fields lie above chunk 0: complete when chunk 0 passes
      if (f1_last_q) begin
        emeta_q <= meta_q;
        eslot_q <= f1_slot_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: backward Horner step Q <- ZINV Q + K e (one 32 x (32 + P) matrix between
  // registers); the step of chunk 0 gives the sum to align
  // ---------------------------------------------------------------------------------------
  // Columns of the fold matrices (elaboration only): column k holds bit k of every row.
  function automatic logic [63:0][31:0] crc_cols(int unsigned which);
    logic [63:0][31:0] c;
    logic [31:0][63:0] rows;
    logic [31:0] col;
    for (int unsigned r = 0; r < 32; r++) begin
      rows[r] = (which == 0) ? tab_zinv(5'(r)) : ((which == 1) ? tab_k(5'(r)) : tab_f(5'(r)));
    end
    for (int unsigned k = 0; k < 64; k++) begin
      for (int unsigned r = 0; r < 32; r++) begin
        col[r] = rows[r][k];
      end
      c[k] = col;
    end
    return c;
  endfunction

  localparam logic [63:0][31:0] ZINV_COL = crc_cols(0);
  localparam logic [63:0][31:0] K_COL = crc_cols(1);
  localparam logic [63:0][31:0] F_COL = crc_cols(2);

  // The matrices summed by columns: each register or chunk bit adds its constant column.
  // The same XOR matrices as one parity per row, written so that a simulator evaluates
  // word operations; each is evaluated in the enabled branch of the register it loads.
  function automatic logic [31:0] horner_step(logic [31:0] q, logic [P-1:0] e);
    logic [31:0] x;
    x = '0;
    for (int unsigned k = 0; k < 32; k++) begin
      x ^= {32{q[k]}} & ZINV_COL[k];
    end
    for (int unsigned k = 0; k < P; k++) begin
      x ^= {32{e[k]}} & K_COL[k];
    end
    return x;
  endfunction

  function automatic logic [31:0] align(logic [31:0] q);
    logic [31:0] x;
    x = '0;
    for (int unsigned k = 0; k < 32; k++) begin
      x ^= {32{q[k]}} & F_COL[k];
    end
    return x;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_q     <= '0;
      fin_v_q <= 1'b0;
    end else begin
      if (adv && f2_v_q) begin
        q_q <= f2_last_q ? '0 : horner_step(q_q, f2_e_q);
      end
      if (adv && f2_v_q && f2_last_q) begin
        fin_v_q <= 1'b1;
      end else if (fin_v_q) begin
        fin_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && f2_v_q && f2_last_q) begin
      qfin_q <= horner_step(q_q, f2_e_q);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: alignment crc_lin = F Q (second matrix, between registers)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_v_q <= 1'b0;
    end else if (fin_v_q) begin
      crc_v_q <= 1'b1;
    end else if (end_go) begin
      crc_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_v_q) begin
      crc_lin_q <= align(qfin_q);
    end
  end

  // ---------------------------------------------------------------------------------------
  // End stage: checks once the root count is there
  // ---------------------------------------------------------------------------------------
  logic      [IDN_CRC_W-1:0] e_crc;
  idn_atag_t                 e_atag;
  logic                      roots_ok;
  logic                      crc_ok;
  logic                      atag_ok;

  assign e_atag   = idn_atag_t'(emeta_q[IDN_ATAG_W-1:0]);
  assign e_crc    = emeta_q[META_BITS-1:IDN_ATAG_W];
  // A nonzero syndrome with a degree-0 locator locates nothing: a root failure
  assign roots_ok = (done_i.roots == IDN_CBITS_W'(done_i.deg)) && (done_i.deg != '0);
  assign crc_ok   = (done_i.ctx.crc_calc ^ crc_lin_q) == (done_i.ctx.crc_stored ^ e_crc);
  assign atag_ok  = (done_i.ctx.atag_stored ^ e_atag) == done_i.ctx.job.atag;

  always_comb begin
    end_res       = '0;
    end_res.slot  = done_i.ctx.job.slot;
    end_res.tag   = done_i.ctx.job.tag;
    end_res.sect  = done_i.ctx.job.sect;
    end_res.cbits = IDN_CBITS_W'(done_i.deg);
    if (!roots_ok) begin
      end_res.res = IDN_SR_UNC_ROOTS;
    end else if (!crc_ok) begin
      end_res.res = IDN_SR_UNC_CRC;
    end else if (!atag_ok) begin
      end_res.res = IDN_SR_UNC_ATAG;
    end else begin
      end_res.res = IDN_SR_CORRECTED;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output FIFOs
  // ---------------------------------------------------------------------------------------
  idn_fifo #(
      .T    (wrd_t),
      .DEPTH(WFIFO_D)
  ) u_wfifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wpush || end_go),
      .in_ready_o (wfifo_in_ready),
      .in_data_i  (wfifo_in),
      .out_valid_o(wrd_valid_o),
      .out_ready_i(wrd_ready_i),
      .out_data_o (wfifo_out),
      .count_o    (wfifo_cnt)
  );

  assign wrd_end_o  = wfifo_out.is_end;
  assign wrd_slot_o = wfifo_out.slot;
  assign wrd_idx_o  = wfifo_out.idx;
  assign wrd_mask_o = wfifo_out.mask;

  idn_fifo #(
      .T    (idn_sec_res_t),
      .DEPTH(EFIFO_D)
  ) u_efifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (end_go),
      .in_ready_o (efifo_in_ready),
      .in_data_i  (end_res),
      .out_valid_o(end_valid_o),
      .out_ready_i(end_ready_i),
      .out_data_o (end_o),
      .count_o    (efifo_cnt)
  );

`ifndef SYNTHESIS
  a_wrd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrd_valid_o && !wrd_ready_i |=> wrd_valid_o && $stable(
      wfifo_out
  ));
  // An end marker leaves only with its result
  a_end_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrd_valid_o && wrd_ready_i && wrd_end_o |-> end_valid_o && end_ready_i);
  a_end_only_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_ready_i && end_valid_o |-> wrd_valid_o && wrd_ready_i && wrd_end_o);
  a_no_wpush_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wpush || end_go) |-> wfifo_in_ready);
  // Every end marker has its result: the end FIFO never holds more than the word FIFO
  a_end_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(efifo_cnt) <= 32'(wfifo_cnt));
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wpush && end_go));
  // The root count follows the sector's blocks: the end stage has the sector's CRC
  a_done_after_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    end_go |-> (done_i.ctx.job.slot == eslot_q));
  // The last block of a sector is block 0
  a_last_blk0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blk_valid_i && blk_ready_o |-> (blk_last_i == (blk_i.blk == '0)));
`endif

endmodule

// idn_lane_wr: spare-area writer of one codec lane (encode jobs).
// Function: from start_i, assembles the spare words of one sector (word S/WB onward):
//   the eight metadata bytes (address tag, CRC-32), then the parity field taken from the
//   parity stream of the cascade, shifted right by the degree deficit D (the D zero bits
//   at the top of the m*t-bit field). The parity stream is zero after deg g_t samples (the
//   FIR cascade runs from a zero input), so the pad bits and the rest of the last unit are
//   zero without a mask; then zero bytes to the end of the word. Words go to a FIFO
//   that holds a whole spare area, so the parity stream needs no back-pressure; the last
//   word is issued only when the done FIFO has room, and enc_done follows its acceptance
//   by the buffer port.
// Latency: parity unit to word FIFO 1 cycle after the word fills; enc_done 1 cycle after
//   the last write is accepted.
// Handshakes: wr valid/ready (to the port), enc_done valid/ready; start_i only when idle.
module idn_lane_wr #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type buf_req_t = logic,
    localparam int unsigned P = CFG.LANE_W
) (
    input logic clk_i,
    input logic rst_ni,
    // Sector start (at the parity launch)
    input logic start_i,
    input idn_pkg::idn_enc_done_t done_i,  // slot, tag and sector of the sector
    input logic [63:0] meta_i,  // area bytes S .. S+7, byte b at [8b+7:8b]
    input logic [6:0] par_sh_i,  // D
    input logic [6:0] par_units_i,  // parity field units
    output logic busy_o,  // a sector is held (start to enc_done)
    output logic par_busy_o,  // parity units of the sector still to come
    // Parity stream from the cascade
    input logic par_valid_i,
    input logic [P-1:0] par_blk_i,
    // Spare words to the buffer port
    output logic wr_valid_o,
    input logic wr_ready_i,
    output buf_req_t wr_req_o,
    output logic wr_last_o,  // the word on wr_req_o is the sector's last
    input logic wr_done_i,  // the last word was taken by the buffer
    // Encode result
    output idn_pkg::idn_enc_done_t enc_done_o,
    output logic enc_done_valid_o,
    input logic enc_done_ready_i
);

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_lane_wr: illegal configuration");
  end

  localparam int unsigned DW = CFG.AXI_DW;
  localparam int unsigned BB = P / 8;
  localparam int unsigned UW = DW / P;
  localparam int unsigned SL_W = (UW > 1) ? $clog2(UW) : 1;
  localparam int unsigned MU = 8 / BB;  // metadata units
  localparam int unsigned WB = DW / 8;
  localparam int unsigned DATA_WORDS = CFG.SECTOR_BYTES / WB;
  localparam int unsigned SPARE_MAX = (8 + idn_pkg::idn_parity_bytes(CFG, CFG.T_MAX) + WB - 1) / WB;
  localparam logic [SL_W-1:0] SL_LAST = SL_W'(UW - 1);
  localparam bit META_FULL = (MU == UW);  // the metadata fill the first spare word

  typedef struct packed {
    logic                            last;   // last spare word of the sector
    logic [idn_pkg::IDN_BWORD_W-1:0] word;
    logic [DW-1:0]                   wdata;
  } spare_t;

  if (MU * BB != 8 || MU > UW) begin : g_check
    $error("idn_lane_wr: the metadata must fill whole units of the first spare word");
  end

  // ---------------------------------------------------------------------------------------
  // Sector context and parity field funnel
  // ---------------------------------------------------------------------------------------
  idn_pkg::idn_enc_done_t         done_q;  // slot, tag and sector of the held sector
  logic                           busy_q;
  logic                           par_busy_q;
  logic                   [  6:0] par_sh_q;
  logic                   [  6:0] par_units_q;
  logic                   [  6:0] pcnt_q;
  logic                   [P-1:0] par_prev_q;
  logic                   [P-1:0] funnel;
  logic                   [P-1:0] field_unit;
  logic                           par_take;
  logic                           par_last;

  assign par_take   = par_valid_i && par_busy_q;
  assign par_last   = (pcnt_q == par_units_q - 7'd1);

  // Field unit j: the last D bits of FIR block j-1, then the first P-D bits of block j.
  assign funnel     = P'({par_prev_q, par_blk_i} >> par_sh_q);
  assign field_unit = funnel;

  // ---------------------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------------------
  logic   [                  DW-1:0] asm_q;
  logic   [                SL_W-1:0] slot_q;
  logic   [idn_pkg::IDN_BWORD_W-1:0] word_q;
  logic   [                  DW-1:0] asm_next;
  logic                              push;
  spare_t                            push_data;
  logic   [                  DW-1:0] meta_word;
  logic                              enc_done_push;

  always_comb begin
    asm_next = asm_q;
    for (int s = 0; s < UW; s++) begin
      if (SL_W'(s) == slot_q) begin
        for (int q = 0; q < BB; q++) begin
          asm_next[8*(s*BB+q)+:8] = field_unit[P-1-8*q-:8];
        end
      end
    end
  end

  // A first spare word made of metadata only is pushed at the start.
  assign meta_word = DW'(meta_i);
  assign push      = (start_i && META_FULL) || (par_take && ((slot_q == SL_LAST) || par_last));

  always_comb begin
    push_data.last  = par_last;
    push_data.word  = word_q;
    push_data.wdata = asm_next;
    if (start_i) begin
      push_data.last  = 1'b0;
      push_data.word  = idn_pkg::IDN_BWORD_W'(DATA_WORDS);
      push_data.wdata = meta_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      par_busy_q <= 1'b0;
      pcnt_q     <= '0;
      slot_q     <= '0;
    end else begin
      if (start_i) begin
        busy_q     <= 1'b1;
        par_busy_q <= 1'b1;
        pcnt_q     <= '0;
        slot_q     <= SL_W'(MU % UW);
      end else if (par_take) begin
        pcnt_q     <= pcnt_q + 7'd1;
        slot_q     <= (slot_q == SL_LAST) ? '0 : slot_q + SL_W'(1);
        par_busy_q <= !par_last;
      end
      if (enc_done_push) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      done_q      <= done_i;
      par_sh_q    <= par_sh_i;
      par_units_q <= par_units_i;
      par_prev_q  <= '0;
      asm_q       <= META_FULL ? '0 : meta_word;
      word_q      <= idn_pkg::IDN_BWORD_W'(DATA_WORDS + (META_FULL ? 1 : 0));
    end else if (par_take) begin
      par_prev_q <= par_blk_i;
      asm_q      <= ((slot_q == SL_LAST) || par_last) ? '0 : asm_next;
      if (slot_q == SL_LAST) begin
        word_q <= word_q + idn_pkg::IDN_BWORD_W'(1);
      end
    end
  end

  assign busy_o     = busy_q;
  assign par_busy_o = par_busy_q;

  // ---------------------------------------------------------------------------------------
  // Spare-word FIFO (a whole spare area) and the done FIFO
  // ---------------------------------------------------------------------------------------
  logic sf_in_ready;
  logic sf_out_valid;
  spare_t sf_out;
  logic sf_pop;
  logic dn_in_ready;
  idn_pkg::idn_enc_done_t done_info;
  logic [$clog2(SPARE_MAX+1)-1:0] sf_count;
  logic [1:0] dn_count;

  idn_fifo #(
      .T    (spare_t),
      .DEPTH(SPARE_MAX)
  ) u_spare_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (sf_in_ready),
      .in_data_i  (push_data),
      .out_valid_o(sf_out_valid),
      .out_ready_i(sf_pop),
      .out_data_o (sf_out),
      .count_o    (sf_count)
  );

  // The last word waits for room for its enc_done; enc_done follows the buffer's
  // acceptance of that word (one sector at a time, so the room is still there).
  assign wr_valid_o    = sf_out_valid && (!sf_out.last || dn_in_ready);
  assign sf_pop        = wr_valid_o && wr_ready_i;
  assign wr_last_o     = sf_out.last;
  assign enc_done_push = wr_done_i;

  always_comb begin
    wr_req_o       = '0;
    wr_req_o.we    = 1'b1;
    wr_req_o.slot  = done_q.slot;
    wr_req_o.word  = sf_out.word;
    wr_req_o.wdata = sf_out.wdata;
  end

  assign done_info = done_q;

  idn_fifo #(
      .T    (idn_pkg::idn_enc_done_t),
      .DEPTH(2)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enc_done_push),
      .in_ready_o (dn_in_ready),
      .in_data_i  (done_info),
      .out_valid_o(enc_done_valid_o),
      .out_ready_i(enc_done_ready_i),
      .out_data_o (enc_done_o),
      .count_o    (dn_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> sf_in_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);
  // A sector starts with an empty spare FIFO and its enc_done always finds room.
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (sf_count == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_done_push |-> (dn_count < 2'd2));
  assert property (@(posedge clk_i) disable iff (!rst_ni) par_valid_i |-> par_busy_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enc_done_valid_o && !enc_done_ready_i |=> enc_done_valid_o &&
                   $stable(
      enc_done_o
  ));
`endif

endmodule

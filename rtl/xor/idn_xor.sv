// idn_xor: XOR engine; contexts of sector data for parity across dies and rebuild.
// Function: NCTX contexts of one two-plane page each, in two single-port banks (even and
//   odd data words). Two streams (0: program data as fetched, 1: corrected read data) XOR
//   each word into the context word of the same context, sector and word index; commands
//   clear, register accumulates and read a context out (idn_xor_ctx, idn_xor_sweep).
//   Read-modify-write pipeline: S0 picks one stream word (round-robin) and reads its bank;
//   S1 registers the RAM data; S2 XORs (the old word forwarded from S3 or S4 when an older
//   word of the same address is still in flight); S3 writes. A read in S0 and the write in
//   S3 are three words apart: for in-order words of one stream they lie in different banks;
//   a head word whose bank is the one S3 writes waits a cycle (or the other stream goes).
// Latency: a stream word taken in cycle c is issued at c + 1 at the earliest (input FIFO)
//   and written at c + 4; the last word of an accumulate lowers the count at c + 5.
// Handshakes: streams valid/ready through two-entry FIFOs (ready from state only); a
//   sustained one word per cycle on one stream, the two streams together one word per
//   cycle; commands valid/ready; read-out valid/ready; poison and outcome valid only.
module idn_xor #(
    parameter  idn_pkg::idn_cfg_t CFG     = idn_pkg::IDN_CFG_DATACENTER,
    parameter  type               word_t  = logic,
    // Every accumulate has an outcome and every poison belongs to one (idn_xor_ctx)
    parameter  bit                ORDERED = 1'b1,
    localparam int unsigned       NCTX    = idn_pkg::idn_xor_ctxs(CFG),
    localparam int unsigned       N_STR   = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Command port
    input  idn_pkg::idn_xor_cmd_t                cmd_i,
    input  logic                                 cmd_valid_i,
    output logic                                 cmd_ready_o,
    // Accumulate streams (0: program data, 1: corrected read data)
    input  idn_pkg::idn_xor_sw_t     [N_STR-1:0] sw_i,
    input  word_t                    [N_STR-1:0] sw_data_i,
    input  logic                     [N_STR-1:0] sw_valid_i,
    output logic                     [N_STR-1:0] sw_ready_o,
    // Poison port (the DMA) and outcome port (the recovery engine), each always taken
    input  idn_pkg::idn_xor_poison_t             poison_i,
    input  logic                                 poison_valid_i,
    input  idn_pkg::idn_xor_poison_t             pout_i,
    input  logic                                 pout_valid_i,
    // Read-out stream
    output idn_pkg::idn_xor_ro_t                 ro_o,
    output word_t                                ro_data_o,
    output logic                                 ro_valid_o,
    input  logic                                 ro_ready_i,
    // Status vector, one entry per context
    output idn_pkg::idn_xor_st_t     [ NCTX-1:0] st_o
);

  localparam int unsigned SECTS = CFG.PLANES * idn_pkg::idn_spp(CFG);
  localparam int unsigned DWORDS = idn_pkg::idn_data_words(CFG);
  localparam int unsigned CW = SECTS * DWORDS;  // words per context
  localparam int unsigned K_W = $clog2(CW);
  localparam int unsigned WD_W = $clog2(DWORDS);
  localparam int unsigned DEPTH = NCTX * CW / 2;  // rows per bank
  localparam int unsigned RA_W = $clog2(DEPTH);
  localparam int unsigned XA_W = RA_W + 1;  // bank and row: full word address
  localparam int unsigned RUN = 16;  // words of one stream before the other goes first
  localparam int unsigned RUN_W = $clog2(RUN);

  typedef logic [RA_W-1:0] row_t;
  typedef logic [XA_W-1:0] xaddr_t;

  typedef struct packed {
    idn_pkg::idn_xor_sw_t sw;
    word_t                data;
  } in_ent_t;

  if (!idn_pkg::idn_cfg_ok(CFG)) begin : g_check_cfg
    $fatal(1, "idn_xor: illegal configuration");
  end
  if ($bits(word_t) != CFG.AXI_DW) begin : g_check_word
    $fatal(1, "idn_xor: word_t must be one buffer word");
  end
  if ((DWORDS < 2) || ((DWORDS & (DWORDS - 1)) != 0) || ((SECTS & (SECTS - 1)) != 0)) begin
    : g_check_pow2
    $fatal(1, "idn_xor: words per sector (at least 2) and sectors per page: powers of two");
  end
  if ((NCTX < 1) || (NCTX > idn_pkg::IDN_XCTX_MAX) || ((NCTX & (NCTX - 1)) != 0)) begin
    : g_check_ctx
    $fatal(1, "idn_xor: one, two or four XOR contexts");
  end

  // Full word address {row, bank} of a context word: bank = data word bit 0.
  function automatic xaddr_t xaddr(logic [idn_pkg::IDN_XCTX_W-1:0] ctx, idn_pkg::idn_sect_t sect,
                                   logic [idn_pkg::IDN_BWORD_W-1:0] word);
    logic [K_W-1:0] k;
    k = K_W'((32'(sect) << WD_W) | 32'(word));
    return XA_W'((32'(ctx) << K_W) | 32'(k));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Input FIFOs
  // ---------------------------------------------------------------------------------------
  in_ent_t [N_STR-1:0] head;
  logic    [N_STR-1:0] head_v;
  logic    [N_STR-1:0] pop;

  for (genvar i = 0; i < N_STR; i++) begin : g_in
    in_ent_t       ent;
    logic    [1:0] fill;
    logic          unused_fill;
    assign unused_fill = ^fill;
    assign ent.sw = sw_i[i];
    assign ent.data = sw_data_i[i];
    idn_fifo #(
        .T    (in_ent_t),
        .DEPTH(2)
    ) u_in_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (sw_valid_i[i]),
        .in_ready_o (sw_ready_o[i]),
        .in_data_i  (ent),
        .out_valid_o(head_v[i]),
        .out_ready_i(pop[i]),
        .out_data_o (head[i]),
        .count_o    (fill)
    );
  end

  // ---------------------------------------------------------------------------------------
  // S0: pick one word, read its bank
  // ---------------------------------------------------------------------------------------
  logic                              sweep_idle;
  logic                              sweep_own;
  logic    [idn_pkg::IDN_XCTX_W-1:0] sweep_ctx;
  logic    [                    1:0] sweep_req;
  logic    [                    1:0] sweep_we;
  row_t                              sweep_addr;
  word_t   [                    1:0] bank_rdata;
  logic    [              N_STR-1:0] elig;
  logic    [              N_STR-1:0] gnt;
  logic                              cur_q;
  logic    [              RUN_W-1:0] run_q;
  logic                              pref;
  logic                              issue;
  in_ent_t                           s0;
  xaddr_t                            a0;
  logic                              v1_q;
  logic                              v2_q;
  logic                              v3_q;
  in_ent_t                           s1_q;
  xaddr_t                            a1_q;
  in_ent_t                           s2_q;
  xaddr_t                            a2_q;
  word_t                             old2_q;
  logic                              f3_q;
  logic                              f4_q;
  logic    [idn_pkg::IDN_XCTX_W-1:0] ctx3_q;
  logic                              str1_q;  // the word in S1 (S2, S3) is of stream 1
  logic                              str2_q;
  logic                              str3_q;
  logic                              last3_q;
  xaddr_t                            a3_q;
  word_t                             res3_q;
  word_t                             res4_q;
  word_t                             old2;

  // A word waits while a sweep is pending or runs (the sweep owns both banks once the
  // pipeline is empty) and while S3 writes the bank it would read.
  for (genvar i = 0; i < N_STR; i++) begin : g_elig
    assign elig[i] = head_v[i] && sweep_idle && !(v3_q && (head[i].sw.word[0] == a3_q[0]));
  end
  // Runs of up to RUN words per stream: in-order words of one stream never meet the S3
  // write in their bank, while a switch of streams can cost a cycle or two (the words of the
  // two streams in flight have unrelated banks). After RUN words of one stream the other
  // one goes first, so neither waits longer than RUN words while both are valid.
  assign pref   = (run_q == RUN_W'(RUN - 1)) ? !cur_q : cur_q;
  assign gnt[0] = elig[0] && (!elig[1] || !pref);
  assign gnt[1] = elig[1] && (!elig[0] || pref);
  assign issue  = |gnt;
  assign pop    = gnt;
  assign s0     = gnt[1] ? head[1] : head[0];
  assign a0     = xaddr(s0.sw.ctx, s0.sw.sect, s0.sw.word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q <= 1'b0;
      run_q <= '0;
    end else if (issue) begin
      cur_q <= gnt[1];
      run_q <= (gnt[1] == cur_q) ? run_q + RUN_W'(1) : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pipeline registers; the forwarding matches are formed in S1 for S2
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
    end else begin
      v1_q <= issue;
      v2_q <= v1_q;
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q   <= s0;
      a1_q   <= a0;
      str1_q <= gnt[1];
    end
    if (v1_q) begin
      s2_q   <= s1_q;
      a2_q   <= a1_q;
      str2_q <= str1_q;
      old2_q <= bank_rdata[a1_q[0]];
      // S2 of now is S3 when this word is in S2; S3 of now is S4 then.
      f3_q   <= v2_q && (a2_q == a1_q);
      f4_q   <= v3_q && (a3_q == a1_q);
    end
    if (v2_q) begin
      ctx3_q <= s2_q.sw.ctx;
      last3_q <= s2_q.sw.last;
      str3_q <= str2_q;
      a3_q <= a2_q;
      res3_q <= s2_q.data ^ old2;
    end
    if (v3_q) begin
      res4_q <= res3_q;
    end
  end

  // The RAM read of the word in S2 missed the writes of the two words issued just before
  // it (in S3 and S4 now): the youngest matching one gives the old value.
  assign old2 = f3_q ? res3_q : (f4_q ? res4_q : old2_q);

  // ---------------------------------------------------------------------------------------
  // Stream-1 words per context from the input FIFO to the write in S3
  // ---------------------------------------------------------------------------------------
  // A cancel ends the words of an accumulate that sends no further word; for a read (stream
  // 1) the words it ends may still be in flight. The DMA retires a delivery only once its
  // stream words left its FIFO, so the words of a read that ends with a cancel are in this
  // engine (input FIFO to S3) or written when the cancel comes. The context unit holds a
  // cancel while its context has a stream-1 word here: the count falls only once the
  // read's words are written, and no clear can put them into the next stripe.
  localparam int unsigned H_W = 3;  // two FIFO entries and S1..S3: at most five words
  typedef logic [H_W-1:0] hcnt_t;

  hcnt_t [NCTX-1:0] h1_q;
  logic  [NCTX-1:0] held1_q;  // registered from the next count

  for (genvar c = 0; c < NCTX; c++) begin : g_held
    logic  hin;
    logic  hout;
    hcnt_t h1_d;
    assign hin  = sw_valid_i[1] && sw_ready_o[1] && (32'(sw_i[1].ctx) == c);
    assign hout = v3_q && str3_q && (32'(ctx3_q) == c);
    assign h1_d = h1_q[c] + hcnt_t'(hin) - hcnt_t'(hout);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        h1_q[c]    <= '0;
        held1_q[c] <= 1'b0;
      end else begin
        h1_q[c]    <= h1_d;
        held1_q[c] <= (h1_d != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // RAM banks: bank b holds the context words with data word bit 0 = b
  // ---------------------------------------------------------------------------------------
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic  req;
    logic  we;
    row_t  addr;
    word_t wdata;
    always_comb begin
      req   = 1'b0;
      we    = 1'b0;
      addr  = '0;
      wdata = res3_q;
      if (sweep_own) begin
        req   = sweep_req[b];
        we    = sweep_we[b];
        addr  = sweep_addr;
        wdata = '0;
      end else if (v3_q && (a3_q[0] == 1'(b))) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = a3_q[XA_W-1:1];
      end else if (issue && (a0[0] == 1'(b))) begin
        req  = 1'b1;
        addr = a0[XA_W-1:1];
      end
    end
    idn_ram_sp #(
        .WIDTH(CFG.AXI_DW),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Command unit and sweeps
  // ---------------------------------------------------------------------------------------
  logic                           start_valid;
  logic                           start_readout;
  logic                           start_poisoned;
  logic [idn_pkg::IDN_XCTX_W-1:0] start_ctx;

  idn_xor_ctx #(
      .CFG    (CFG),
      .ORDERED(ORDERED)
  ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_i           (cmd_i),
      .cmd_valid_i     (cmd_valid_i),
      .cmd_ready_o     (cmd_ready_o),
      .poison_i        (poison_i),
      .poison_valid_i  (poison_valid_i),
      .pout_i          (pout_i),
      .pout_valid_i    (pout_valid_i),
      .dec_valid_i     (v3_q && last3_q),
      .dec_ctx_i       (ctx3_q),
      .held1_i         (held1_q),
      .sweep_idle_i    (sweep_idle),
      .sweep_busy_i    (!sweep_idle),
      .sweep_ctx_i     (sweep_ctx),
      .start_valid_o   (start_valid),
      .start_readout_o (start_readout),
      .start_poisoned_o(start_poisoned),
      .start_ctx_o     (start_ctx),
      .st_o            (st_o)
  );

  idn_xor_sweep #(
      .CFG   (CFG),
      .word_t(word_t),
      .RA_W  (RA_W)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (start_valid),
      .start_readout_i (start_readout),
      .start_poisoned_i(start_poisoned),
      .start_ctx_i     (start_ctx),
      .pipe_empty_i    (!v1_q && !v2_q && !v3_q),
      .idle_o          (sweep_idle),
      .own_o           (sweep_own),
      .ctx_o           (sweep_ctx),
      .bank_req_o      (sweep_req),
      .bank_we_o       (sweep_we),
      .bank_addr_o     (sweep_addr),
      .bank_rdata_i    (bank_rdata),
      .ro_o            (ro_o),
      .ro_data_o       (ro_data_o),
      .ro_valid_o      (ro_valid_o),
      .ro_ready_i      (ro_ready_i)
  );

`ifndef SYNTHESIS
  function automatic int unsigned held_sum();
    int unsigned n;
    n = 0;
    for (int c = 0; c < NCTX; c++) n += 32'(h1_q[c]);
    return n;
  endfunction

  for (genvar i = 0; i < N_STR; i++) begin : g_sva_in
    a_sw_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_valid_i[i] && !sw_ready_o[i] |=> sw_valid_i[i] && $stable(
        sw_i[i]
    ) && $stable(
        sw_data_i[i]
    ))
    else $error("idn_xor: stream %0d word dropped or changed while waiting", i);
    a_sw_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_valid_i[i] |-> (32'(sw_i[i].ctx) < NCTX) && (32'(sw_i[i].sect) < SECTS)
                        && (32'(sw_i[i].word) < DWORDS))
    else $error("idn_xor: stream %0d context, sector or word out of range", i);
  end
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("idn_xor: both streams granted in one cycle");
  a_bank_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && v3_q |-> (a0[0] != a3_q[0]))
  else $error("idn_xor: the read and the write of one cycle hit one bank");
  a_held_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_sum() <= 5)
  else $error("idn_xor: more stream-1 words counted than the input FIFO and pipeline hold");
  a_no_issue_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_own |-> !issue && !v3_q)
  else $error("idn_xor: stream word in the banks during a sweep");
`endif

endmodule

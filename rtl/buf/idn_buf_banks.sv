// idn_buf_banks: banked sector SRAM with per-bank round-robin arbitration.
// Function: N_CLI client ports (buf_req_t: slot, word, write enable, data) share BUF_BANKS
//   single-port banks. Word w of slot s has the linear address s * SLOT_WORDS + w; its bank
//   is the low LB bits of that address and its row the rest, so consecutive words of a slot
//   sit in consecutive banks and a streaming client rotates over all banks. The bank index
//   needs only the low bits of slot and word; the row is formed per client in parallel with
//   the arbitration. Each bank grants one request per cycle by round-robin among the clients
//   addressing it.
// Latency: a read granted in cycle c (valid and ready high) returns on rsp_o with
//   rsp_valid_o in cycle c + RD_LAT (3): c+1 bank access register, c+2 RAM data, c+3
//   response register. Every read has the same latency, so responses of one client return
//   in request order. A write granted in cycle c is visible to any read granted after c.
// Handshakes: req valid/ready per client (ready depends on valid: the grant); rsp has no
//   ready: a client issues a read only when it can take the response.
module idn_buf_banks #(
    parameter idn_pkg::idn_cfg_t CFG = idn_pkg::IDN_CFG_DATACENTER,
    parameter type buf_req_t = logic,
    parameter type buf_rsp_t = logic,
    parameter int unsigned N_CLI = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Client request ports
    input  buf_req_t [N_CLI-1:0] req_i,
    input  logic     [N_CLI-1:0] req_valid_i,
    output logic     [N_CLI-1:0] req_ready_o,
    // Client read responses
    output buf_rsp_t [N_CLI-1:0] rsp_o,
    output logic     [N_CLI-1:0] rsp_valid_o
);

  localparam int unsigned BANKS = CFG.BUF_BANKS;
  localparam int unsigned LB = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned SLOT_WORDS = idn_pkg::idn_slot_words(CFG);
  localparam int unsigned TOT_WORDS = CFG.BUF_SECTORS * SLOT_WORDS;
  localparam int unsigned LIN_W = $clog2(TOT_WORDS);
  localparam int unsigned ROWS = TOT_WORDS / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned CLI_W = (N_CLI > 1) ? $clog2(N_CLI) : 1;
  localparam int unsigned DW = CFG.AXI_DW;

  typedef logic [LIN_W-1:0] lin_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [LB-1:0] bank_t;
  typedef logic [CLI_W-1:0] cli_t;
  typedef logic [DW-1:0] word_t;

  if (BANKS < 2) begin : g_check_banks
    $fatal(1, "idn_buf_banks: at least two banks are required");
  end
  if (TOT_WORDS % BANKS != 0) begin : g_check_rows
    $fatal(1, "idn_buf_banks: BUF_SECTORS * slot words must be a multiple of BUF_BANKS");
  end
  if ($bits(buf_rsp_t) != DW) begin : g_check_rsp
    $fatal(1, "idn_buf_banks: buf_rsp_t must be one buffer word");
  end

  // ---------------------------------------------------------------------------------------
  // Stage 0: per-client bank and row, per-bank arbitration
  // ---------------------------------------------------------------------------------------
  bank_t [N_CLI-1:0]            cli_bank;
  row_t  [N_CLI-1:0]            cli_row;
  logic  [BANKS-1:0][N_CLI-1:0] bank_req;
  logic  [BANKS-1:0][N_CLI-1:0] bank_gnt;

  // The low bits of a product depend only on the low bits of its factors, so the bank index
  // is a LB-bit multiply-add; the row is the full constant multiply-add shifted down.
  for (genvar i = 0; i < N_CLI; i++) begin : g_cli_addr
    lin_t lin;
    assign lin = LIN_W'(req_i[i].slot) * LIN_W'(SLOT_WORDS) + LIN_W'(req_i[i].word);
    assign cli_row[i] = ROW_W'(lin >> LB);
    assign cli_bank[i] = bank_t'(bank_t'(req_i[i].slot) * bank_t'(SLOT_WORDS)
                                 + bank_t'(req_i[i].word));
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < N_CLI; i++) begin
        bank_req[b][i] = req_valid_i[i] && (cli_bank[i] == bank_t'(b));
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_arb
    logic [$clog2(N_CLI)-1:0] gnt_idx;
    // Every grant is used (the grant is the client's ready), so it is acknowledged at once.
    idn_rr_arb #(
        .N(N_CLI)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (bank_req[b]),
        .gnt_o    (bank_gnt[b]),
        .gnt_idx_o(gnt_idx),
        .ack_i    (1'b1),
        .lock_i   (1'b0)
    );
    logic unused_gnt_idx;
    assign unused_gnt_idx = ^gnt_idx;
  end

  // A client addresses one bank, so at most one bank grants it.
  always_comb begin
    req_ready_o = '0;
    for (int b = 0; b < BANKS; b++) begin
      req_ready_o |= bank_gnt[b];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: bank access registers (drive the RAM)
  // ---------------------------------------------------------------------------------------
  logic  [BANKS-1:0] acc_v_q;
  logic  [BANKS-1:0] acc_we_q;
  row_t  [BANKS-1:0] acc_row_q;
  word_t [BANKS-1:0] acc_wdata_q;
  cli_t  [BANKS-1:0] acc_cli_q;

  row_t  [BANKS-1:0] sel_row;
  word_t [BANKS-1:0] sel_wdata;
  logic  [BANKS-1:0] sel_we;
  cli_t  [BANKS-1:0] sel_cli;

  // One-hot AND-OR selection of the granted request per bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      sel_row[b]   = '0;
      sel_wdata[b] = '0;
      sel_we[b]    = 1'b0;
      sel_cli[b]   = '0;
      for (int i = 0; i < N_CLI; i++) begin
        if (bank_gnt[b][i]) begin
          sel_row[b] |= cli_row[i];
          sel_wdata[b] |= req_i[i].wdata;
          sel_we[b] |= req_i[i].we;
          sel_cli[b] |= cli_t'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_v_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        acc_v_q[b] <= (bank_gnt[b] != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BANKS; b++) begin
      if (bank_gnt[b] != '0) begin
        acc_we_q[b]    <= sel_we[b];
        acc_row_q[b]   <= sel_row[b];
        acc_wdata_q[b] <= sel_wdata[b];
        acc_cli_q[b]   <= sel_cli[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Banks; stage 2: read data out of the RAM
  // ---------------------------------------------------------------------------------------
  word_t [BANKS-1:0] ram_rdata;
  logic  [BANKS-1:0] rd2_v_q;
  cli_t  [BANKS-1:0] rd2_cli_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    idn_ram_sp #(
        .WIDTH(DW),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (acc_v_q[b]),
        .we_i   (acc_we_q[b]),
        .addr_i (acc_row_q[b]),
        .wdata_i(acc_wdata_q[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd2_v_q <= '0;
    end else begin
      rd2_v_q <= acc_v_q & ~acc_we_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BANKS; b++) begin
      if (acc_v_q[b]) begin
        rd2_cli_q[b] <= acc_cli_q[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: per-client response registers
  // ---------------------------------------------------------------------------------------
  logic  [N_CLI-1:0] rsp_v_d;
  word_t [N_CLI-1:0] rsp_d;
  logic  [N_CLI-1:0] rsp_v_q;
  word_t [N_CLI-1:0] rsp_q;

  // A client has at most one read in any stage, so at most one bank matches it.
  always_comb begin
    for (int i = 0; i < N_CLI; i++) begin
      rsp_v_d[i] = 1'b0;
      rsp_d[i]   = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (rd2_v_q[b] && (rd2_cli_q[b] == cli_t'(i))) begin
          rsp_v_d[i] = 1'b1;
          rsp_d[i] |= ram_rdata[b];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_v_q <= '0;
    end else begin
      rsp_v_q <= rsp_v_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N_CLI; i++) begin
      if (rsp_v_d[i]) begin
        rsp_q[i] <= rsp_d[i];
      end
    end
  end

  for (genvar i = 0; i < N_CLI; i++) begin : g_rsp
    assign rsp_o[i] = buf_rsp_t'(rsp_q[i]);
  end
  assign rsp_valid_o = rsp_v_q;

`ifndef SYNTHESIS
  for (genvar i = 0; i < N_CLI; i++) begin : g_sva_cli
    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[i] && !req_ready_o[i] |=> req_valid_i[i] && $stable(
        req_i[i]
    ))
    else $error("idn_buf_banks: client %0d dropped or changed a pending request", i);
    a_req_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i[i] |-> (32'(req_i[i].slot) < CFG.BUF_SECTORS)
                         && (32'(req_i[i].word) < SLOT_WORDS))
    else $error("idn_buf_banks: client %0d slot or word out of range", i);
  end
  for (genvar b = 0; b < BANKS; b++) begin : g_sva_bank
    a_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[b]))
    else $error("idn_buf_banks: bank %0d grant not one-hot", b);
  end
  for (genvar i = 0; i < N_CLI; i++) begin : g_sva_rsp
    logic [BANKS-1:0] rd_match;
    for (genvar b = 0; b < BANKS; b++) begin : g_match
      assign rd_match[b] = rd2_v_q[b] && (rd2_cli_q[b] == cli_t'(i));
    end
    a_rsp_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_match))
    else $error("idn_buf_banks: two banks answer client %0d in one cycle", i);
  end
`endif

endmodule

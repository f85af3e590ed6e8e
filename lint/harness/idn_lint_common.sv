// idn_lint_common: lint and elaboration top for the common cells.
// Function: instantiates every common cell with configuration-derived types and sizes,
//   drives the inputs from a free-running LFSR per clock domain and folds every output
//   into a register, so no logic is optimized away. The harness has no ports: its clocks
//   and reset are tied off (the design is only read by lint and elaboration, never
//   simulated), which keeps every net driven.
// Latency, handshakes: none.
`include "idn_typedefs.svh"

module idn_lint_common;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  localparam int unsigned LFSR_W = 32;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;
  localparam int unsigned ARB_N = 4;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned FIFO_DEPTH = 5;
  localparam int unsigned RAM_FIFO_DEPTH = 2 * CFG.BUF_SECTORS;
  localparam int unsigned CREDIT_MAX = 6;
  localparam int unsigned CREDIT_RET = 2;
  localparam int unsigned BIG_RAM_DEPTH = 4 * CFG.BUF_SECTORS;
  localparam int unsigned SMALL_RAM_DEPTH = 16;

  logic clk_core;
  logic clk_host;
  logic rst_core_n;
  logic rst_host_n;

  assign clk_core   = 1'b0;
  assign clk_host   = 1'b0;
  assign rst_core_n = 1'b1;
  assign rst_host_n = 1'b1;

  // ---------------------------------------------------------------------------------------
  // Stimulus: one Fibonacci LFSR per clock domain
  // ---------------------------------------------------------------------------------------
  logic [LFSR_W-1:0] lfsr_core_q;
  logic [LFSR_W-1:0] lfsr_host_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      lfsr_core_q <= LFSR_W'(1);
    end else begin
      lfsr_core_q <= {lfsr_core_q[LFSR_W-2:0], ^(lfsr_core_q & LFSR_TAPS)};
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      lfsr_host_q <= LFSR_W'(1);
    end else begin
      lfsr_host_q <= {lfsr_host_q[LFSR_W-2:0], ^(lfsr_host_q & LFSR_TAPS)};
    end
  end

  // Wide stimulus words built from the LFSRs
  localparam int unsigned STIM_W = 2048;

  logic                  [STIM_W-1:0] stim_core;
  logic                  [STIM_W-1:0] stim_host;
  mem_req_t                           mem_req_stim;
  axi_w_t                             axi_w_stim;
  buf_word_t                          buf_word_stim;
  idn_pkg::idn_reg_req_t              reg_req_stim;
  logic                               rst_req_nq;

  assign stim_core     = {(STIM_W / LFSR_W) {lfsr_core_q}};
  assign stim_host     = {(STIM_W / LFSR_W) {lfsr_host_q}};
  assign mem_req_stim  = stim_core[$bits(mem_req_t)-1:0];
  assign axi_w_stim    = stim_host[$bits(axi_w_t)-1:0];
  assign buf_word_stim = stim_core[$bits(buf_word_t)-1:0];
  assign reg_req_stim  = stim_host[$bits(idn_pkg::idn_reg_req_t)-1:0];

  // Reset request of the reset synchronizer: a register used only as an asynchronous reset.
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      rst_req_nq <= 1'b1;
    end else begin
      rst_req_nq <= lfsr_host_q[12];
    end
  end

  // ---------------------------------------------------------------------------------------
  // FIFOs
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned RAM_FIFO_CNT_W = $clog2(RAM_FIFO_DEPTH + 1);

  logic                           fifo_in_ready;
  logic                           fifo_out_valid;
  mem_req_t                       fifo_out_data;
  logic      [    FIFO_CNT_W-1:0] fifo_count;
  logic                           fifo_ft_in_ready;
  logic                           fifo_ft_out_valid;
  mem_req_t                       fifo_ft_out_data;
  logic      [    FIFO_CNT_W-1:0] fifo_ft_count;
  logic                           fifo_ram_in_ready;
  logic                           fifo_ram_out_valid;
  buf_word_t                      fifo_ram_out_data;
  logic      [RAM_FIFO_CNT_W-1:0] fifo_ram_count;

  idn_fifo #(
      .T    (mem_req_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_core),
      .rst_ni     (rst_core_n),
      .in_valid_i (lfsr_core_q[0]),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (mem_req_stim),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(lfsr_core_q[1]),
      .out_data_o (fifo_out_data),
      .count_o    (fifo_count)
  );

  idn_fifo #(
      .T           (mem_req_t),
      .DEPTH       (FIFO_DEPTH),
      .FALL_THROUGH(1'b1)
  ) u_fifo_ft (
      .clk_i      (clk_core),
      .rst_ni     (rst_core_n),
      .in_valid_i (lfsr_core_q[2]),
      .in_ready_o (fifo_ft_in_ready),
      .in_data_i  (mem_req_stim),
      .out_valid_o(fifo_ft_out_valid),
      .out_ready_i(lfsr_core_q[3]),
      .out_data_o (fifo_ft_out_data),
      .count_o    (fifo_ft_count)
  );

  idn_fifo #(
      .T      (buf_word_t),
      .DEPTH  (RAM_FIFO_DEPTH),
      .USE_RAM(1'b1)
  ) u_fifo_ram (
      .clk_i      (clk_core),
      .rst_ni     (rst_core_n),
      .in_valid_i (lfsr_core_q[4]),
      .in_ready_o (fifo_ram_in_ready),
      .in_data_i  (buf_word_stim),
      .out_valid_o(fifo_ram_out_valid),
      .out_ready_i(lfsr_core_q[5]),
      .out_data_o (fifo_ram_out_data),
      .count_o    (fifo_ram_count)
  );

  logic   afifo_wr_ready;
  logic   afifo_rd_valid;
  axi_w_t afifo_rd_data;
  logic   afifo_ram_wr_ready;
  logic   afifo_ram_rd_valid;
  axi_w_t afifo_ram_rd_data;

  idn_fifo_async #(
      .T    (axi_w_t),
      .DEPTH(8)
  ) u_fifo_async (
      .wr_clk_i  (clk_host),
      .wr_rst_ni (rst_host_n),
      .wr_valid_i(lfsr_host_q[0]),
      .wr_ready_o(afifo_wr_ready),
      .wr_data_i (axi_w_stim),
      .rd_clk_i  (clk_core),
      .rd_rst_ni (rst_core_n),
      .rd_valid_o(afifo_rd_valid),
      .rd_ready_i(lfsr_core_q[6]),
      .rd_data_o (afifo_rd_data)
  );

  idn_fifo_async #(
      .T      (axi_w_t),
      .DEPTH  (16),
      .USE_RAM(1'b1)
  ) u_fifo_async_ram (
      .wr_clk_i  (clk_host),
      .wr_rst_ni (rst_host_n),
      .wr_valid_i(lfsr_host_q[1]),
      .wr_ready_o(afifo_ram_wr_ready),
      .wr_data_i (axi_w_stim),
      .rd_clk_i  (clk_core),
      .rd_rst_ni (rst_core_n),
      .rd_valid_o(afifo_ram_rd_valid),
      .rd_ready_i(lfsr_core_q[7]),
      .rd_data_o (afifo_ram_rd_data)
  );

  // ---------------------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------------------
  logic                  [3:0] sync_q;
  logic                        rst_sync_n;
  logic                        pulse_busy;
  logic                        pulse_dst;
  logic                        hs_src_ready;
  logic                        hs_dst_valid;
  idn_pkg::idn_reg_req_t       hs_dst_data;

  idn_sync #(
      .WIDTH (4),
      .STAGES(3)
  ) u_sync (
      .clk_i (clk_core),
      .rst_ni(rst_core_n),
      .d_i   (lfsr_host_q[11:8]),
      .q_o   (sync_q)
  );

  idn_rst_sync u_rst_sync (
      .clk_i (clk_core),
      .rst_ni(rst_req_nq),
      .rst_no(rst_sync_n)
  );

  idn_pulse_sync u_pulse_sync (
      .src_clk_i  (clk_host),
      .src_rst_ni (rst_host_n),
      .src_pulse_i(lfsr_host_q[13] && !pulse_busy),
      .src_busy_o (pulse_busy),
      .dst_clk_i  (clk_core),
      .dst_rst_ni (rst_core_n),
      .dst_pulse_o(pulse_dst)
  );

  idn_handshake_sync #(
      .T(idn_pkg::idn_reg_req_t)
  ) u_handshake_sync (
      .src_clk_i  (clk_host),
      .src_rst_ni (rst_host_n),
      .src_valid_i(lfsr_host_q[14]),
      .src_ready_o(hs_src_ready),
      .src_data_i (reg_req_stim),
      .dst_clk_i  (clk_core),
      .dst_rst_ni (rst_core_n),
      .dst_valid_o(hs_dst_valid),
      .dst_ready_i(lfsr_core_q[7]),
      .dst_data_o (hs_dst_data)
  );

  // ---------------------------------------------------------------------------------------
  // RAM wrappers: one above the flop limit (macros in a macro build), one below
  // ---------------------------------------------------------------------------------------
  localparam int unsigned BIG_AW = $clog2(BIG_RAM_DEPTH);
  localparam int unsigned SMALL_AW = $clog2(SMALL_RAM_DEPTH);

  buf_word_t        ram_big_rdata;
  logic      [31:0] ram_small_rdata;
  logic      [31:0] ram_tp_rdata;

  idn_ram_sp #(
      .WIDTH(CFG.AXI_DW),
      .DEPTH(BIG_RAM_DEPTH)
  ) u_ram_sp_big (
      .clk_i  (clk_core),
      .req_i  (lfsr_core_q[8]),
      .we_i   (lfsr_core_q[9]),
      .addr_i (lfsr_core_q[10+:BIG_AW]),
      .wdata_i(buf_word_stim),
      .rdata_o(ram_big_rdata)
  );

  idn_ram_sp #(
      .WIDTH(32),
      .DEPTH(SMALL_RAM_DEPTH)
  ) u_ram_sp_small (
      .clk_i  (clk_core),
      .req_i  (lfsr_core_q[11]),
      .we_i   (lfsr_core_q[12]),
      .addr_i (lfsr_core_q[13+:SMALL_AW]),
      .wdata_i(lfsr_core_q),
      .rdata_o(ram_small_rdata)
  );

  idn_ram_tp #(
      .WIDTH(32),
      .DEPTH(CFG.BUF_SECTORS * 16)
  ) u_ram_tp (
      .clk_i    (clk_core),
      .wr_en_i  (lfsr_core_q[14]),
      .wr_addr_i(lfsr_core_q[15+:$clog2(CFG.BUF_SECTORS*16)]),
      .wr_data_i(lfsr_host_q),
      .rd_en_i  (lfsr_core_q[16]),
      .rd_addr_i(lfsr_core_q[2+:$clog2(CFG.BUF_SECTORS*16)]),
      .rd_data_o(ram_tp_rdata)
  );

  logic [31:0] ram_2clk_rdata;

  idn_ram_2clk #(
      .WIDTH(32),
      .DEPTH(SMALL_RAM_DEPTH)
  ) u_ram_2clk (
      .wr_clk_i (clk_host),
      .wr_en_i  (lfsr_host_q[14]),
      .wr_addr_i(lfsr_host_q[15+:$clog2(SMALL_RAM_DEPTH)]),
      .wr_data_i(lfsr_host_q),
      .rd_clk_i (clk_core),
      .rd_en_i  (lfsr_core_q[17]),
      .rd_addr_i(lfsr_core_q[18+:$clog2(SMALL_RAM_DEPTH)]),
      .rd_data_o(ram_2clk_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Arbiters and credits
  // ---------------------------------------------------------------------------------------
  localparam int unsigned ARB_IDX_W = $clog2(ARB_N);
  localparam int unsigned CREDIT_W = $clog2(CREDIT_MAX + 1);
  localparam int unsigned CREDIT_RET_W = $clog2(CREDIT_RET + 1);

  logic [    ARB_N-1:0] rr_gnt;
  logic [ARB_IDX_W-1:0] rr_gnt_idx;
  logic [    ARB_N-1:0] wrr_gnt;
  logic [ARB_IDX_W-1:0] wrr_gnt_idx;
  logic                 credit_has;
  logic [ CREDIT_W-1:0] credit_avail;

  idn_rr_arb #(
      .N(ARB_N)
  ) u_rr_arb (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .req_i    (lfsr_core_q[20+:ARB_N]),
      .gnt_o    (rr_gnt),
      .gnt_idx_o(rr_gnt_idx),
      .ack_i    (lfsr_core_q[24] && (rr_gnt != '0)),
      .lock_i   (lfsr_core_q[25])
  );

  idn_wrr_arb #(
      .N       (ARB_N),
      .WEIGHT_W(WEIGHT_W)
  ) u_wrr_arb (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .req_i    (lfsr_core_q[21+:ARB_N]),
      .weight_i (lfsr_host_q),
      .gnt_o    (wrr_gnt),
      .gnt_idx_o(wrr_gnt_idx),
      .ack_i    (lfsr_core_q[26] && (wrr_gnt != '0)),
      .lock_i   (lfsr_core_q[27]),
      .cancel_i (1'b0)
  );

  idn_credit_cnt #(
      .MAX    (CREDIT_MAX),
      .MAX_RET(CREDIT_RET)
  ) u_credit_cnt (
      .clk_i       (clk_core),
      .rst_ni      (rst_core_n),
      .take_i      (lfsr_core_q[28] && credit_has),
      .has_credit_o(credit_has),
      .avail_o     (credit_avail),
      .ret_i       (lfsr_core_q[29+:CREDIT_RET_W])
  );

  // ---------------------------------------------------------------------------------------
  // Clock gate and combinational helpers
  // ---------------------------------------------------------------------------------------
  localparam int unsigned POP_W = $clog2(LFSR_W + 1);
  localparam int unsigned LZC_W = $clog2(LFSR_W);

  logic             clk_gated;
  logic             gated_q;
  logic [POP_W-1:0] pop_cnt;
  logic [LZC_W-1:0] tz_cnt;
  logic             tz_empty;
  logic [LZC_W-1:0] lz_cnt;
  logic             lz_empty;
  logic [      1:0] oh_bin;

  idn_clk_gate u_clk_gate (
      .clk_i    (clk_core),
      .en_i     (lfsr_core_q[30]),
      .test_en_i(lfsr_core_q[31]),
      .clk_o    (clk_gated)
  );

  always_ff @(posedge clk_gated or negedge rst_core_n) begin
    if (!rst_core_n) begin
      gated_q <= 1'b0;
    end else begin
      gated_q <= ~gated_q;
    end
  end

  idn_popcount #(
      .WIDTH(LFSR_W)
  ) u_popcount (
      .in_i (lfsr_core_q),
      .cnt_o(pop_cnt)
  );

  idn_lzc #(
      .WIDTH       (LFSR_W),
      .MODE_LEADING(1'b0)
  ) u_tzc (
      .in_i   (lfsr_core_q),
      .cnt_o  (tz_cnt),
      .empty_o(tz_empty)
  );

  idn_lzc #(
      .WIDTH       (LFSR_W),
      .MODE_LEADING(1'b1)
  ) u_lzc (
      .in_i   (lfsr_host_q),
      .cnt_o  (lz_cnt),
      .empty_o(lz_empty)
  );

  idn_onehot_to_bin #(
      .N(4)
  ) u_onehot_to_bin (
      .clk_i   (clk_core),
      .rst_ni  (rst_core_n),
      .onehot_i(lfsr_core_q[3:0] & (~lfsr_core_q[3:0] + 4'd1)),
      .bin_o   (oh_bin)
  );

  // SECDED on a buffer word: the encoder's check bits, disturbed by the stimulus, into the
  // staged decoder.
  localparam int unsigned SD_W = $bits(buf_word_t);
  localparam int unsigned SD_NCW = SD_W / 64;
  localparam int unsigned SD_R = idn_secded_pkg::idn_secded_r(64);
  logic [SD_NCW*SD_R-1:0] sd_check;
  logic                   sd_valid;
  logic [       SD_W-1:0] sd_data;
  logic [     SD_NCW-1:0] sd_sec;
  logic [     SD_NCW-1:0] sd_ded;
  logic [SD_NCW*SD_R-1:0] sd_syn;

  idn_secded_enc #(
      .DATA_W   (SD_W),
      .CW_DATA_W(64)
  ) u_secded_enc (
      .clk_i  (clk_core),
      .rst_ni (rst_core_n),
      .data_i (buf_word_stim),
      .check_o(sd_check)
  );

  idn_secded_dec #(
      .DATA_W   (SD_W),
      .CW_DATA_W(64),
      .PIPE     (1)
  ) u_secded_dec (
      .clk_i     (clk_core),
      .rst_ni    (rst_core_n),
      .valid_i   (lfsr_core_q[5]),
      .data_i    (buf_word_stim ^ SD_W'(stim_core[STIM_W-1:STIM_W-SD_W])),
      .check_i   (sd_check ^ stim_core[SD_NCW*SD_R-1:0]),
      .valid_o   (sd_valid),
      .data_o    (sd_data),
      .sec_o     (sd_sec),
      .ded_o     (sd_ded),
      .syndrome_o(sd_syn)
  );

  // ---------------------------------------------------------------------------------------
  // Output fold
  // ---------------------------------------------------------------------------------------
  logic fold_core_q;
  logic fold_host_q;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      fold_core_q <= 1'b0;
    end else begin
      fold_core_q <= ^{fifo_in_ready, fifo_out_valid, fifo_out_data, fifo_count,
                       fifo_ft_in_ready, fifo_ft_out_valid, fifo_ft_out_data, fifo_ft_count,
                       fifo_ram_in_ready, fifo_ram_out_valid, fifo_ram_out_data,
                       fifo_ram_count, afifo_rd_valid, afifo_rd_data, afifo_ram_rd_valid,
                       afifo_ram_rd_data, ram_2clk_rdata, sync_q, rst_sync_n,
                       pulse_dst, hs_dst_valid, hs_dst_data, ram_big_rdata,
                       ram_small_rdata, ram_tp_rdata, rr_gnt, rr_gnt_idx, wrr_gnt,
                       wrr_gnt_idx, credit_avail, gated_q, pop_cnt, tz_cnt, tz_empty,
                       lz_cnt, lz_empty, oh_bin, sd_valid, sd_data, sd_sec, sd_ded,
                       sd_syn};
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      fold_host_q <= 1'b0;
    end else begin
      fold_host_q <= ^{afifo_wr_ready, afifo_ram_wr_ready, pulse_busy, hs_src_ready};
    end
  end

endmodule

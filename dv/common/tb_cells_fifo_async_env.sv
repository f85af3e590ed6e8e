// tb_cells_fifo_async_env: drives and checks one idn_fifo_async between two clocks
//   (flop or two-clock RAM storage, USE_RAM).
// Function: a write-side source holding valid and data until accepted, a read-side sink
//   with random ready, busy probabilities set by the top, and a scoreboard queue shared by
//   the two domains. The raw reset from the top goes through one idn_rst_sync per domain
//   (asynchronous assertion on both sides at once, synchronous release per side); the
//   model is cleared while it is asserted. Counts words and detects a stalled output.
module tb_cells_fifo_async_env #(
    parameter int unsigned DEPTH   = 8,
    parameter bit          USE_RAM = 1'b0,
    parameter string       TAG     = "afifo"
) (
    input  logic        wr_clk_i,
    input  logic        rd_clk_i,
    input  logic        rst_ni,       // raw reset, asynchronous to both clocks
    input  int unsigned wr_busy_pct,
    input  int unsigned rd_busy_pct,
    output int unsigned words_o       // words checked at the output
);
  import cells_tb_pkg::*;

  typedef logic [23:0] word_t;
  localparam int unsigned STUCK_MAX = 16;

  logic                      wr_rst_n;
  logic                      rd_rst_n;
  logic                      wr_valid;
  logic                      wr_ready;
  word_t                     wr_data;
  logic                      rd_valid;
  logic                      rd_ready;
  word_t                     rd_data;
  int unsigned               stuck;

  cells_scoreboard #(word_t) sb = new(TAG);

  idn_rst_sync u_wr_rst (
      .clk_i (wr_clk_i),
      .rst_ni(rst_ni),
      .rst_no(wr_rst_n)
  );

  idn_rst_sync u_rd_rst (
      .clk_i (rd_clk_i),
      .rst_ni(rst_ni),
      .rst_no(rd_rst_n)
  );

  idn_fifo_async #(
      .T      (word_t),
      .DEPTH  (DEPTH),
      .USE_RAM(USE_RAM)
  ) u_dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

  always @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_valid <= 1'b0;
    end else if (!wr_valid || wr_ready) begin
      wr_valid <= (($urandom % 100) >= wr_busy_pct);
      wr_data  <= word_t'($urandom);
    end
  end

  always @(posedge rd_clk_i or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ready <= 1'b0;
    end else begin
      rd_ready <= (($urandom % 100) >= rd_busy_pct);
    end
  end

  // Both sides are reset together, so the model is empty while the raw reset is low.
  always @(negedge rst_ni) begin
    sb.clear();
    sb.popped = 0;
    words_o   = 0;
  end

  always @(posedge wr_clk_i) begin
    if (wr_rst_n && wr_valid && wr_ready) begin
      sb.push(wr_data);
    end
  end

  always @(posedge rd_clk_i) begin
    if (!rd_rst_n) begin
      stuck = 0;
    end else begin
      if (rd_valid && rd_ready) begin
        sb.check(rd_data);
        words_o = sb.popped;
      end
      stuck = (sb.size() != 0 && !rd_valid) ? stuck + 1 : 0;
      if (stuck > STUCK_MAX) begin
        cells_test_ctrl::error($sformatf("%s: words held without rd_valid", TAG));
        stuck = 0;
      end
    end
  end

  final begin
    $display("%s: %0d written in total, %0d read since the last reset", TAG, sb.pushed, sb.popped);
  end

endmodule

// tb_cells_fifo_async: unit test of idn_fifo_async (and idn_rst_sync in its reset path).
// Function: six asynchronous FIFOs between a 2.0 ns and a 2.5 ns clock (non-integer
//   ratio), depth 4 and 16 in flops and depth 16 in a two-clock RAM, in the fast-to-slow
//   and the slow-to-fast direction. Phases of
//   random backpressure, including a full FIFO (slow reader) and an empty one (slow
//   writer), and resets in mid-traffic. Each FIFO must carry at least MIN_WORDS words in
//   order and without loss.
module tb_cells_fifo_async;
  import cells_tb_pkg::*;

  localparam int unsigned NUM_ENV = 6;
  localparam int unsigned PHASES = 16;
  localparam int unsigned PHASE_NS = 8000;
  localparam int unsigned MIN_WORDS = 5000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic        clk_fast;  // 2.0 ns
  logic        clk_slow;  // 2.5 ns
  logic        rst_n;
  int unsigned wr_busy;
  int unsigned rd_busy;
  int unsigned words               [NUM_ENV];

  initial begin
    clk_fast = 1'b0;
    forever #1ns clk_fast = ~clk_fast;
  end

  initial begin
    clk_slow = 1'b0;
    #0.37ns;
    forever #1.25ns clk_slow = ~clk_slow;
  end

  tb_cells_fifo_async_env #(
      .DEPTH(4),
      .TAG  ("fast_to_slow_d4")
  ) u_e0 (
      .wr_clk_i(clk_fast),
      .rd_clk_i(clk_slow),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .words_o(words[0])
  );
  tb_cells_fifo_async_env #(
      .DEPTH(16),
      .TAG  ("fast_to_slow_d16")
  ) u_e1 (
      .wr_clk_i(clk_fast),
      .rd_clk_i(clk_slow),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .words_o(words[1])
  );
  tb_cells_fifo_async_env #(
      .DEPTH(4),
      .TAG  ("slow_to_fast_d4")
  ) u_e2 (
      .wr_clk_i(clk_slow),
      .rd_clk_i(clk_fast),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .words_o(words[2])
  );
  tb_cells_fifo_async_env #(
      .DEPTH(16),
      .TAG  ("slow_to_fast_d16")
  ) u_e3 (
      .wr_clk_i(clk_slow),
      .rd_clk_i(clk_fast),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .words_o(words[3])
  );
  tb_cells_fifo_async_env #(
      .DEPTH  (16),
      .USE_RAM(1'b1),
      .TAG    ("fast_to_slow_d16_ram")
  ) u_e4 (
      .wr_clk_i(clk_fast),
      .rd_clk_i(clk_slow),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .words_o(words[4])
  );
  tb_cells_fifo_async_env #(
      .DEPTH  (16),
      .USE_RAM(1'b1),
      .TAG    ("slow_to_fast_d16_ram")
  ) u_e5 (
      .wr_clk_i(clk_slow),
      .rd_clk_i(clk_fast),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .words_o(words[5])
  );

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_fast);
    cells_test_ctrl::fail("watchdog");
  end

  initial begin
    int unsigned total[NUM_ENV];
    cells_test_ctrl::start("cells_fifo_async");
    total = '{default: 0};
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    wr_busy = 0;
    rd_busy = 0;
    #20ns rst_n = 1'b1;
    for (int p = 0; p < PHASES; p++) begin
      case (p % 4)
        0: begin
          wr_busy = 0;
          rd_busy = 0;
        end  // streaming
        1: begin
          wr_busy = 10;
          rd_busy = 80;
        end  // mostly full
        2: begin
          wr_busy = 80;
          rd_busy = 10;
        end  // mostly empty
        default: begin
          wr_busy = $urandom % 100;
          rd_busy = $urandom % 100;
        end
      endcase
      #(PHASE_NS * 1ns);
      if ((p % 5) == 4) begin
        // Reset in mid-traffic, asserted at an arbitrary time.
        for (int e = 0; e < NUM_ENV; e++) total[e] += words[e];
        #0.13ns rst_n = 1'b0;
        #(cells_test_ctrl::urange(3, 20) * 1ns) rst_n = 1'b1;
      end
    end
    wr_busy = 100;
    rd_busy = 0;
    #400ns;
    for (int e = 0; e < NUM_ENV; e++) begin
      total[e] += words[e];
      if (total[e] < MIN_WORDS) begin
        cells_test_ctrl::error($sformatf("env %0d carried only %0d words", e, total[e]));
      end
    end
    cells_test_ctrl::finish();
  end

endmodule

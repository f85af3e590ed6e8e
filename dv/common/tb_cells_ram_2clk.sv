// tb_cells_ram_2clk: unit test of idn_ram_2clk and of the RAM storage of idn_fifo_async.
// Function: two environments between a 2.0 ns and a 2.5 ns clock (non-integer ratio, no
//   coinciding edges), one writing on the fast and reading on the slow clock, one the
//   other way. Each checks random RAM accesses against a reference array and runs a flop
//   and a RAM-backed FIFO of depth 16 in lockstep (same ready, valid and data every
//   cycle) through phases of random backpressure, full and empty, and resets in
//   mid-traffic. Each FIFO pair must carry at least MIN_WORDS words.
module tb_cells_ram_2clk;
  import cells_tb_pkg::*;

  localparam int unsigned NUM_ENV = 2;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned PHASES = 10;
  localparam int unsigned PHASE_NS = 8000;
  localparam int unsigned MIN_WORDS = 5000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic        clk_fast;  // 2.0 ns
  logic        clk_slow;  // 2.5 ns
  logic        rst_n;
  int unsigned wr_busy;
  int unsigned rd_busy;
  logic        done                [NUM_ENV];
  int unsigned reads               [NUM_ENV];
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

  tb_cells_ram_2clk_env #(
      .CYCLES(CYCLES),
      .TAG   ("fast_to_slow")
  ) u_e0 (
      .wr_clk_i(clk_fast),
      .rd_clk_i(clk_slow),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .done_o(done[0]),
      .reads_o(reads[0]),
      .words_o(words[0])
  );
  tb_cells_ram_2clk_env #(
      .CYCLES(CYCLES),
      .TAG   ("slow_to_fast")
  ) u_e1 (
      .wr_clk_i(clk_slow),
      .rd_clk_i(clk_fast),
      .rst_ni(rst_n),
      .wr_busy_pct(wr_busy),
      .rd_busy_pct(rd_busy),
      .done_o(done[1]),
      .reads_o(reads[1]),
      .words_o(words[1])
  );

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_fast);
    cells_test_ctrl::fail("watchdog");
  end

  initial begin
    int unsigned total[NUM_ENV];
    cells_test_ctrl::start("cells_ram_2clk");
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
      if ((p % 4) == 3) begin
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
    for (int e = 0; e < NUM_ENV; e++) begin
      while (!done[e]) @(posedge clk_fast);
      $display("env %0d: %0d RAM reads and %0d FIFO words checked", e, reads[e], total[e]);
    end
    cells_test_ctrl::finish();
  end

endmodule

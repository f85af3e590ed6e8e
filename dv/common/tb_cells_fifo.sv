// tb_cells_fifo: unit test of idn_fifo.
// Function: runs flop FIFOs of depth 1, 2, 3, 4 and 5, fall-through FIFOs of depth 1 and
//   3, a struct-typed FIFO, and RAM-backed FIFOs of depth 2, 7 and 37 side by side
//   through phases of random backpressure on either side, streaming, and resets in
//   mid-traffic. Checks data order, count, ready and valid against a queue model, and
//   full throughput (one pop per cycle) in the streaming phase for depths of 2 and more.
module tb_cells_fifo;
  import cells_tb_pkg::*;

  localparam int unsigned NUM_ENV = 11;
  localparam int unsigned PHASES = 24;
  localparam int unsigned PHASE_CYCLES = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef struct packed {
    logic [4:0]  tag;
    logic [40:0] addr;
    logic        last;
  } beat_t;

  logic        clk;
  logic        rst_n;
  int unsigned in_busy;
  int unsigned out_busy;
  logic        measure;
  int unsigned pops     [NUM_ENV];
  int unsigned cycles   [NUM_ENV];
  bit          need_full[NUM_ENV];

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  tb_cells_fifo_env #(
      .DEPTH(1),
      .TAG  ("flop_d1")
  ) u_e0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[0]),
      .cycles_o(cycles[0])
  );
  tb_cells_fifo_env #(
      .DEPTH(2),
      .TAG  ("flop_d2")
  ) u_e1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[1]),
      .cycles_o(cycles[1])
  );
  tb_cells_fifo_env #(
      .DEPTH(3),
      .TAG  ("flop_d3")
  ) u_e2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[2]),
      .cycles_o(cycles[2])
  );
  tb_cells_fifo_env #(
      .DEPTH(4),
      .TAG  ("flop_d4")
  ) u_e3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[3]),
      .cycles_o(cycles[3])
  );
  tb_cells_fifo_env #(
      .DEPTH(5),
      .TAG  ("flop_d5")
  ) u_e4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[4]),
      .cycles_o(cycles[4])
  );
  tb_cells_fifo_env #(
      .DEPTH(1),
      .FALL_THROUGH(1),
      .TAG("ft_d1")
  ) u_e5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[5]),
      .cycles_o(cycles[5])
  );
  tb_cells_fifo_env #(
      .DEPTH(3),
      .FALL_THROUGH(1),
      .TAG("ft_d3")
  ) u_e6 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[6]),
      .cycles_o(cycles[6])
  );
  tb_cells_fifo_env #(
      .T(beat_t),
      .DEPTH(6),
      .TAG("flop_struct_d6")
  ) u_e7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[7]),
      .cycles_o(cycles[7])
  );
  tb_cells_fifo_env #(
      .DEPTH(2),
      .USE_RAM(1),
      .TAG("ram_d2")
  ) u_e8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[8]),
      .cycles_o(cycles[8])
  );
  tb_cells_fifo_env #(
      .DEPTH(7),
      .USE_RAM(1),
      .TAG("ram_d7")
  ) u_e9 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[9]),
      .cycles_o(cycles[9])
  );
  tb_cells_fifo_env #(
      .T(beat_t),
      .DEPTH(37),
      .USE_RAM(1),
      .TAG("ram_struct_d37")
  ) u_e10 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(in_busy),
      .out_busy_pct(out_busy),
      .measure_i(measure),
      .pops_o(pops[10]),
      .cycles_o(cycles[10])
  );

  // Full throughput is expected from every FIFO that can hold two entries, and from the
  // fall-through FIFO of depth 1 (an entry passes through while the output is taken).
  assign need_full = '{0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  initial begin
    int unsigned phase_len;
    cells_test_ctrl::start("cells_fifo");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    in_busy  = 0;
    out_busy = 0;
    measure  = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Directed streaming: both sides always on.
    repeat (20) @(posedge clk);
    measure = 1'b1;
    repeat (200) @(posedge clk);
    measure = 1'b0;
    @(posedge clk);
    for (int e = 0; e < NUM_ENV; e++) begin
      if (need_full[e] && (pops[e] != cycles[e])) begin
        cells_test_ctrl::error($sformatf(
                               "env %0d: %0d pops in %0d streaming cycles", e, pops[e], cycles[e]));
      end
    end

    // Random phases: backpressure mixes, with a reset in mid-traffic now and then.
    for (int p = 0; p < PHASES; p++) begin
      case ($urandom % 4)
        0: begin
          in_busy  = 10;
          out_busy = 70;
        end  // fills up
        1: begin
          in_busy  = 70;
          out_busy = 10;
        end  // drains
        2: begin
          in_busy  = 30;
          out_busy = 30;
        end
        default: begin
          in_busy  = $urandom % 100;
          out_busy = $urandom % 100;
        end
      endcase
      phase_len = cells_test_ctrl::urange(PHASE_CYCLES / 4, PHASE_CYCLES);
      repeat (phase_len) @(posedge clk);
      if (($urandom % 4) == 0) begin
        // Asynchronous assertion between clock edges, synchronous release.
        #0.3ns rst_n = 1'b0;
        repeat (cells_test_ctrl::urange(1, 4)) @(posedge clk);
        #0.2ns rst_n = 1'b1;
      end
    end

    // Drain: no new input, sink always ready.
    in_busy  = 100;
    out_busy = 0;
    repeat (100) @(posedge clk);
    cells_test_ctrl::finish();
  end

endmodule

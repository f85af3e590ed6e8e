// tb_cells_ram_macro: unit test of the macro tiling of idn_ram_sp and idn_ram_tp.
// Function: built with IDN_ASAP7_MACROS and the macro simulation models, so arrays above
//   4,096 bits are tiled from macros: single-port 40 x 200 (rows and columns), 512 x 96,
//   21 x 300; two-port 32 x 300 and 70 x 130; and a RAM-backed idn_fifo of 40 x 200.
//   Random accesses checked against reference arrays, the FIFO against a queue model.
module tb_cells_ram_macro;
  import cells_tb_pkg::*;

  logic              clk;
  logic              rst_n;
  logic        [4:0] done;
  int unsigned       fifo_pops;
  int unsigned       fifo_cycles;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  tb_cells_ram_sp_env #(
      .WIDTH(40),
      .DEPTH(200),
      .TAG  ("sp_40x200")
  ) u_e0 (
      .clk_i (clk),
      .done_o(done[0])
  );
  tb_cells_ram_sp_env #(
      .WIDTH(512),
      .DEPTH(96),
      .TAG  ("sp_512x96")
  ) u_e1 (
      .clk_i (clk),
      .done_o(done[1])
  );
  tb_cells_ram_sp_env #(
      .WIDTH(21),
      .DEPTH(300),
      .TAG  ("sp_21x300")
  ) u_e2 (
      .clk_i (clk),
      .done_o(done[2])
  );
  tb_cells_ram_tp_env #(
      .WIDTH(32),
      .DEPTH(300),
      .TAG  ("tp_32x300")
  ) u_e3 (
      .clk_i (clk),
      .done_o(done[3])
  );
  tb_cells_ram_tp_env #(
      .WIDTH(70),
      .DEPTH(130),
      .TAG  ("tp_70x130")
  ) u_e4 (
      .clk_i (clk),
      .done_o(done[4])
  );
  tb_cells_fifo_env #(
      .T(logic [39:0]),
      .DEPTH(200),
      .USE_RAM(1),
      .TAG("fifo_ram_40x200")
  ) u_e5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_busy_pct(20),
      .out_busy_pct(35),
      .measure_i(1'b0),
      .pops_o(fifo_pops),
      .cycles_o(fifo_cycles)
  );

  initial begin
    repeat (100000) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  initial begin
    cells_test_ctrl::start("cells_ram_macro");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.2ns rst_n = 1'b1;
    repeat (9000) @(posedge clk);
    #0.3ns rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.2ns rst_n = 1'b1;
    wait (&done);
    cells_test_ctrl::finish();
  end

endmodule

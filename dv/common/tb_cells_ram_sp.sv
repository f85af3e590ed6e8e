// tb_cells_ram_sp: unit test of idn_ram_sp (flop array build).
// Function: three single-port RAMs (8 x 16, 40 x 200, 1 x 2) under random reads and writes,
//   checked against a reference array; read latency 1.
module tb_cells_ram_sp;
  import cells_tb_pkg::*;

  logic       clk;
  logic [2:0] done;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  tb_cells_ram_sp_env #(
      .WIDTH(8),
      .DEPTH(16),
      .TAG  ("sp_8x16")
  ) u_e0 (
      .clk_i (clk),
      .done_o(done[0])
  );
  tb_cells_ram_sp_env #(
      .WIDTH(40),
      .DEPTH(200),
      .TAG  ("sp_40x200")
  ) u_e1 (
      .clk_i (clk),
      .done_o(done[1])
  );
  tb_cells_ram_sp_env #(
      .WIDTH(1),
      .DEPTH(2),
      .TAG  ("sp_1x2")
  ) u_e2 (
      .clk_i (clk),
      .done_o(done[2])
  );

  initial begin
    repeat (100000) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  initial begin
    cells_test_ctrl::start("cells_ram_sp");
    wait (&done);
    cells_test_ctrl::finish();
  end

endmodule

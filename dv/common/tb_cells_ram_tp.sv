// tb_cells_ram_tp: unit test of idn_ram_tp (flop array build).
// Function: three two-port RAMs (16 x 8, 64 x 100, 3 x 5) under random simultaneous reads
//   and writes, checked against a reference array; read latency 1.
module tb_cells_ram_tp;
  import cells_tb_pkg::*;

  logic       clk;
  logic [2:0] done;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  tb_cells_ram_tp_env #(
      .WIDTH(16),
      .DEPTH(8),
      .TAG  ("tp_16x8")
  ) u_e0 (
      .clk_i (clk),
      .done_o(done[0])
  );
  tb_cells_ram_tp_env #(
      .WIDTH(64),
      .DEPTH(100),
      .TAG  ("tp_64x100")
  ) u_e1 (
      .clk_i (clk),
      .done_o(done[1])
  );
  tb_cells_ram_tp_env #(
      .WIDTH(3),
      .DEPTH(5),
      .TAG  ("tp_3x5")
  ) u_e2 (
      .clk_i (clk),
      .done_o(done[2])
  );

  initial begin
    repeat (100000) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  initial begin
    cells_test_ctrl::start("cells_ram_tp");
    wait (&done);
    cells_test_ctrl::finish();
  end

endmodule

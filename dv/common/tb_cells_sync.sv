// tb_cells_sync: unit test of idn_sync.
// Function: a 4-bit, 2-stage and a 1-bit, 3-stage synchronizer. With the input driven
//   from the destination clock, the output must equal the input delayed by exactly
//   STAGES cycles; with an asynchronous input, a value stable for STAGES + 1 cycles must
//   have reached the output, and the output changes no more often than the input.
//   The reset value is checked during reset.
module tb_cells_sync;
  import cells_tb_pkg::*;

  localparam int unsigned W0 = 4;
  localparam int unsigned S0 = 2;
  localparam int unsigned S1 = 3;
  localparam logic [W0-1:0] RST0 = 4'hA;
  localparam int unsigned CYCLES = 20000;

  logic          clk;
  logic          clk_src;  // asynchronous source clock, 3.3 ns
  logic          rst_n;
  logic [W0-1:0] d0;
  logic [W0-1:0] q0;
  logic          d1;
  logic          q1;
  logic [W0-1:0] hist0                                         [$];

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  initial begin
    clk_src = 1'b0;
    #0.7ns;
    forever #1.65ns clk_src = ~clk_src;
  end

  idn_sync #(
      .WIDTH(W0),
      .STAGES(S0),
      .RESET_VALUE(RST0)
  ) u_sync0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d_i(d0),
      .q_o(q0)
  );
  idn_sync #(
      .WIDTH (1),
      .STAGES(S1)
  ) u_sync1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d_i(d1),
      .q_o(q1)
  );

  initial begin
    repeat (10 * CYCLES) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  // Synchronous input: exact latency.
  always @(posedge clk) begin
    if (rst_n) begin
      hist0.push_back(d0);
      if (hist0.size() > S0) begin
        logic [W0-1:0] exp;
        exp = hist0.pop_front();
        if (q0 !== exp) begin
          cells_test_ctrl::error($sformatf("sync0: q %0h, expected %0h", q0, exp));
        end
      end
      d0 <= W0'($urandom);
    end else begin
      hist0.delete();
      if (q0 !== RST0) begin
        cells_test_ctrl::error($sformatf("sync0: reset value %0h", q0));
      end
    end
  end

  // Asynchronous input: held for a random number of source cycles, long enough to settle.
  int unsigned d1_changes = 0;
  int unsigned q1_changes = 0;
  always @(posedge clk_src) begin
    if (rst_n && (($urandom % 8) == 0)) begin
      d1 <= ~d1;
      d1_changes++;
    end
  end

  // Once the input has been stable for STAGES + 1 destination cycles, the output equals it.
  int unsigned stable_cycles = 0;
  logic        d1_prev;
  logic        q1_prev;
  always @(posedge clk) begin
    if (rst_n) begin
      if (q1 != q1_prev) begin
        q1_changes++;
      end
      stable_cycles = (d1 == d1_prev) ? stable_cycles + 1 : 0;
      if ((stable_cycles > S1 + 1) && (q1 != d1)) begin
        cells_test_ctrl::error("sync1: output does not follow a settled input");
      end
    end
    d1_prev = d1;
    q1_prev = q1;
  end

  initial begin
    cells_test_ctrl::start("cells_sync");
    // Reset with a falling edge: a flop clear acts on an edge only in simulation.
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
    d0 = '0;
    d1 = 1'b0;
    repeat (4) @(posedge clk);
    #0.1ns rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    if ((d1_changes < 100) || (q1_changes == 0) || (q1_changes > d1_changes)) begin
      cells_test_ctrl::error(
          $sformatf("sync1: %0d input changes, %0d output changes", d1_changes, q1_changes));
    end
    cells_test_ctrl::finish();
  end

endmodule

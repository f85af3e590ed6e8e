// tb_cells_clk_gate: unit test of idn_clk_gate (simulation latch model).
// Function: the enable and test enable change at random times in both clock phases
//   (as a flop would at a rising edge, and also glitching while the clock is high). The
//   gated clock may only rise at a rising edge of clk_i and only fall at a falling edge;
//   each of its pulses must be a full clock high phase, present exactly when en_i or
//   test_en_i was high at the end of the preceding low phase.
module tb_cells_clk_gate;
  import cells_tb_pkg::*;

  localparam int unsigned CYCLES = 20000;

  logic        clk;
  logic        en;
  logic        test_en;
  logic        clk_gated;
  logic        en_at_rise;
  int unsigned pulses = 0;
  int unsigned expected = 0;

  initial begin
    clk = 1'b0;
    forever #1ns clk = ~clk;
  end

  idn_clk_gate u_dut (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (clk_gated)
  );

  initial begin
    repeat (2 * CYCLES) @(posedge clk);
    cells_test_ctrl::fail("watchdog");
  end

  // The gated clock must only change together with the clock, in the same direction.
  always @(clk_gated) begin
    #1ps;
    if (clk_gated && !clk) begin
      cells_test_ctrl::error("gated clock high while the clock is low");
    end
  end
  realtime clk_rise;
  always @(posedge clk) clk_rise = $realtime;
  always @(posedge clk_gated) begin
    pulses++;
    #1ps;
    if ($realtime - clk_rise != 1ps) begin
      cells_test_ctrl::error("gated clock rises away from a clock edge");
    end
  end
  always @(negedge clk_gated) begin
    if (clk) begin
      cells_test_ctrl::error("gated clock falls while the clock is high");
    end
  end

  // Reference: the enable seen at the end of the low phase decides the next pulse.
  always @(posedge clk) begin
    en_at_rise = en || test_en;
    if (en_at_rise) expected++;
    #0.5ns;
    if (clk_gated !== en_at_rise) begin
      cells_test_ctrl::error($sformatf("gated clock %0b, enable was %0b", clk_gated, en_at_rise));
    end
  end

  initial begin
    cells_test_ctrl::start("cells_clk_gate");
    en      = 1'b0;
    test_en = 1'b0;
    repeat (CYCLES) begin
      // Change after the rising edge (flop-launched), then possibly glitch while high.
      @(posedge clk);
      #0.1ns;
      en      = ($urandom % 2) != 0;
      test_en = ($urandom % 8) == 0;
      if (($urandom % 4) == 0) begin
        #0.4ns en = !en;
        #0.2ns en = !en;
      end
    end
    @(posedge clk);
    #0.5ns;
    if ((pulses != expected) || (pulses < CYCLES / 3)) begin
      cells_test_ctrl::error($sformatf("%0d pulses, %0d expected", pulses, expected));
    end
    cells_test_ctrl::finish();
  end

endmodule

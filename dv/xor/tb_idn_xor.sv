// tb_idn_xor: testbench top of the XOR engine.
// Function: clock, interface, DUT, cycle counter and watchdog; runs the test named by
//   +test=<scenario> (default: +name) with the seed +seed=N (see xor_test for the list).
// Latency, handshakes: none.
module tb_idn_xor;
  import xor_tb_pkg::*;

  localparam longint unsigned DEFAULT_MAX_CYCLES = 300000;

  logic clk;
  string name;
  longint unsigned max_cycles;

  idn_xor_if xif (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    xif.cycle = 0;
  end
  always @(posedge clk) xif.cycle <= xif.cycle + 1;

  // The tests poison contexts without a pending outcome (ORDERED off); xor_outcome
  // registers its accumulates with their outcomes.
  idn_xor #(
      .CFG    (CFG),
      .word_t (buf_word_t),
      .ORDERED(1'b0)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (xif.rst_n),
      .cmd_i         (xif.cmd),
      .cmd_valid_i   (xif.cmd_valid),
      .cmd_ready_o   (xif.cmd_ready),
      .sw_i          (xif.sw),
      .sw_data_i     (xif.sw_data),
      .sw_valid_i    (xif.sw_valid),
      .sw_ready_o    (xif.sw_ready),
      .poison_i      (xif.poison),
      .poison_valid_i(xif.poison_valid),
      .pout_i        (xif.pout),
      .pout_valid_i  (xif.pout_valid),
      .ro_o          (xif.ro),
      .ro_data_o     (xif.ro_data),
      .ro_valid_o    (xif.ro_valid),
      .ro_ready_i    (xif.ro_ready),
      .st_o          (xif.st)
  );

  // Watchdog: a test that does not finish within the cycle limit fails.
  initial begin
    if (!$value$plusargs("name=%s", name)) name = "xor_unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    wait (xif.cycle >= max_cycles);
    $display("IDN-TEST FAIL %s watchdog: %0d cycles", name, max_cycles);
    $fatal(1, "watchdog");
  end

  initial begin
    xor_test t;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    t = new(xif, name);
    t.run();
    $display("IDN-TEST PASS %s", name);
    $finish;
  end

endmodule

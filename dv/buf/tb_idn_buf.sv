// tb_idn_buf: testbench top of the buffer manager.
// Function: clock, interface, DUT, cycle counter and watchdog; runs the test named by
//   +name=<test> with the seed +seed=N (see buf_test for the list).
// Latency, handshakes: none.
module tb_idn_buf;
  import buf_tb_pkg::*;

  localparam longint unsigned DEFAULT_MAX_CYCLES = 400000;

  logic clk;
  string name;
  longint unsigned max_cycles;

  idn_buf_if bif (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    bif.cycle = 0;
  end
  always @(posedge clk) bif.cycle <= bif.cycle + 1;

  idn_buf #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (bif.rst_n),
      .req_i          (bif.req),
      .req_valid_i    (bif.req_valid),
      .req_ready_o    (bif.req_ready),
      .rsp_o          (bif.rsp),
      .rsp_valid_o    (bif.rsp_valid),
      .res_req_i      (bif.res_req),
      .res_req_valid_i(bif.res_req_valid),
      .res_req_ready_o(bif.res_req_ready),
      .res_rsp_o      (bif.res_rsp),
      .res_rsp_valid_o(bif.res_rsp_valid),
      .res_rsp_ready_i(bif.res_rsp_ready),
      .nxt_slot_i     (bif.nxt_slot),
      .nxt_valid_i    (bif.nxt_valid),
      .nxt_ready_o    (bif.nxt_ready),
      .nxt_rsp_o      (bif.nxt_rsp),
      .nxt_rsp_valid_o(bif.nxt_rsp_valid),
      .free_i         (bif.free),
      .free_valid_i   (bif.free_valid),
      .free_ready_o   (bif.free_ready),
      .rel_i          (bif.rel),
      .rel_valid_i    (bif.rel_valid),
      .rel_ready_o    (bif.rel_ready),
      .ctl_i          (bif.ctl),
      .free_count_o   (bif.free_count),
      .prog_room_o    (bif.prog_room)
  );

  // Watchdog: a test that does not finish within the cycle limit fails.
  initial begin
    if (!$value$plusargs("name=%s", name)) name = "buf_unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    wait (bif.cycle >= max_cycles);
    $display("IDN-TEST FAIL %s watchdog: %0d cycles", name, max_cycles);
    $fatal(1, "watchdog");
  end

  initial begin
    buf_test t;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    t = new(bif, name);
    t.run();
    $display("IDN-TEST PASS %s", name);
    $finish;
  end

endmodule

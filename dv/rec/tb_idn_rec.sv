// tb_idn_rec: testbench top of the recovery engine unit bench.
// Function: clock, interface, the DUT (idn_rec), cycle counter and a cycle watchdog; runs
//   the test named by +test=<test> under the name +name=<name> with the seed +seed=N (see
//   rec_test for the list; rec_cbits is in rec_test_cbits, rec_cb in rec_test_cb).
// Latency, handshakes: none.
module tb_idn_rec;
  import rec_tb_pkg::*;

  logic            clk;
  string           name;
  string           test;
  int unsigned     seed;
  longint unsigned max_cycles;

  idn_rec_if rif (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The counter moves 3 time units after the edge, so reports made just after an edge see
  // the cycle of that edge.
  initial begin
    rif.cycle     = 0;
    rif.test_done = 1'b0;
  end
  always @(posedge clk) begin
    #3;
    rif.cycle <= rif.cycle + 1;
  end

  idn_rec #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rif.rst_n),
      .cmd_i          (rif.cmd),
      .cmd_valid_i    (rif.cmd_valid),
      .dec_job_i      (rif.dec_job),
      .dec_land_i     (rif.dec_land),
      .sec_res_i      (rif.sec_res),
      .sec_res_valid_i(rif.sec_res_valid),
      .sec_res_ready_o(rif.sec_res_ready),
      .ev_i           (rif.ev),
      .ev_valid_i     (rif.ev_valid),
      .ev_ready_o     (rif.ev_ready),
      .dma_ev_i       (rif.dma_ev),
      .dma_ev_valid_i (rif.dma_ev_valid),
      .dma_ev_ready_o (rif.dma_ev_ready),
      .deliver_o      (rif.deliver),
      .deliver_valid_o(rif.deliver_valid),
      .deliver_ready_i(rif.deliver_ready),
      .free_o         (rif.free),
      .free_valid_o   (rif.free_valid),
      .free_ready_i   (rif.free_ready),
      .retry_o        (rif.retry),
      .retry_valid_o  (rif.retry_valid),
      .retry_ready_i  (rif.retry_ready),
      .cb_o           (rif.cb),
      .cb_valid_o     (rif.cb_valid),
      .cb_ready_i     (rif.cb_ready),
      .cpl_req_o      (rif.cpl),
      .cpl_req_valid_o(rif.cpl_valid),
      .cpl_req_ready_i(rif.cpl_ready),
      .err_ev_o       (rif.err_ev),
      .err_ev_valid_o (rif.err_ev_valid),
      .ctl_i          (rif.ctl),
      .abort_valid_i  (rif.abort_valid),
      .abort_tag_i    (rif.abort_tag),
      .xpoison_o      (rif.xpoison),
      .xpoison_valid_o(rif.xpoison_valid)
  );

  initial begin
    rec_test t;
    rec_test_cbits tc;
    rec_test_cb tb;
    if (!$value$plusargs("name=%s", name)) name = "rec";
    if (!$value$plusargs("test=%s", test)) test = "rec_drained";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
    process::self().srandom(seed);
    if (test == "rec_cbits") begin
      tc = new(rif, name, test);
      tc.run();
    end else if (test == "rec_cb") begin
      tb = new(rif, name, test);
      tb.run();
    end else begin
      t = new(rif, name, test);
      t.run();
    end
  end

  // Cycle watchdog: a hang fails the test.
  always @(posedge clk) begin
    if ((rif.cycle > max_cycles) && !rif.test_done) begin
      $display("IDN-TEST FAIL %s: watchdog, not finished after %0d cycles", name, max_cycles);
      $fatal(1, "watchdog");
    end
  end
endmodule

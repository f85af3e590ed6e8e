// tb_idn_dma: testbench top of the DMA unit bench.
// Function: clock, interface, the DUT (idn_dma), cycle counter and a last-resort watchdog;
//   runs the test named by +test=<test> under the name +name=<name> with the seed +seed=N,
//   shifted by +rand_skip=N draws (see dma_test for the list). The test's own watchdog
//   reports what is still pending.
// Latency, handshakes: none.
module tb_idn_dma;
  import dma_tb_pkg::*;

  logic            clk;
  string           name;
  string           test;
  longint unsigned max_cycles;

  idn_dma_if dif (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The counter moves 3 time units after the edge, so reports made just after an edge see
  // the cycle of that edge.
  initial begin
    dif.cycle     = 0;
    dif.test_done = 1'b0;
  end
  always @(posedge clk) begin
    #3;
    dif.cycle <= dif.cycle + 1;
  end

  idn_dma #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (dif.rst_n),
      .rd_req_o          (dif.rd_req),
      .rd_req_valid_o    (dif.rd_req_valid),
      .rd_req_ready_i    (dif.rd_req_ready),
      .rd_dat_i          (dif.rd_dat),
      .rd_dat_valid_i    (dif.rd_dat_valid),
      .rd_dat_ready_o    (dif.rd_dat_ready),
      .wr_req_o          (dif.wr_req),
      .wr_req_valid_o    (dif.wr_req_valid),
      .wr_req_ready_i    (dif.wr_req_ready),
      .wr_dat_o          (dif.wr_dat),
      .wr_dat_valid_o    (dif.wr_dat_valid),
      .wr_dat_ready_i    (dif.wr_dat_ready),
      .wr_rsp_i          (dif.wr_rsp),
      .wr_rsp_valid_i    (dif.wr_rsp_valid),
      .wr_rsp_ready_o    (dif.wr_rsp_ready),
      .bufr_req_o        (dif.bufr_req),
      .bufr_req_valid_o  (dif.bufr_req_valid),
      .bufr_req_ready_i  (dif.bufr_req_ready),
      .bufr_rsp_i        (dif.bufr_rsp),
      .bufr_rsp_valid_i  (dif.bufr_rsp_valid),
      .bufw_req_o        (dif.bufw_req),
      .bufw_req_valid_o  (dif.bufw_req_valid),
      .bufw_req_ready_i  (dif.bufw_req_ready),
      .bufw_rsp_i        (dif.bufw_rsp),
      .bufw_rsp_valid_i  (dif.bufw_rsp_valid),
      .nxt_slot_o        (dif.nxt_slot),
      .nxt_valid_o       (dif.nxt_valid),
      .nxt_ready_i       (dif.nxt_ready),
      .nxt_rsp_i         (dif.nxt_rsp),
      .nxt_rsp_valid_i   (dif.nxt_rsp_valid),
      .free_o            (dif.free),
      .free_valid_o      (dif.free_valid),
      .free_ready_i      (dif.free_ready),
      .prog_fetch_i      (dif.prog_fetch),
      .prog_fetch_valid_i(dif.prog_fetch_valid),
      .prog_fetch_ready_o(dif.prog_fetch_ready),
      .enc_job_o         (dif.enc_job),
      .enc_job_valid_o   (dif.enc_job_valid),
      .enc_job_ready_i   (dif.enc_job_ready),
      .enc_done_i        (dif.enc_done),
      .enc_done_valid_i  (dif.enc_done_valid),
      .enc_done_ready_o  (dif.enc_done_ready),
      .prog_ready_tag_o  (dif.prog_ready_tag),
      .prog_ready_valid_o(dif.prog_ready_valid),
      .prog_ready_err_o  (dif.prog_ready_err),
      .deliver_i         (dif.deliver),
      .deliver_valid_i   (dif.deliver_valid),
      .deliver_ready_o   (dif.deliver_ready),
      .dma_ev_o          (dif.dma_ev),
      .dma_ev_valid_o    (dif.dma_ev_valid),
      .dma_ev_ready_i    (dif.dma_ev_ready),
      .sgl_tag_o         (dif.sgl_tag),
      .sgl_valid_o       (dif.sgl_valid),
      .sgl_ready_i       (dif.sgl_ready),
      .sgl_i             (dif.sgl),
      .sgl_valid_i       (dif.sgl_rsp_valid),
      .abort_valid_i     (dif.abort_valid),
      .abort_tag_i       (dif.abort_tag),
      .cmd_valid_i       (dif.cmd_valid),
      .cmd_tag_i         (dif.cmd_tag),
      .xsw1_o            (dif.xsw1),
      .xsw1_data_o       (dif.xsw1_data),
      .xsw1_valid_o      (dif.xsw1_valid),
      .xsw1_ready_i      (dif.xsw1_ready),
      .xpoison_o         (dif.xpoison),
      .xpoison_valid_o   (dif.xpoison_valid),
      // XOR stream 0 and the parity fill: the bench's programs carry no XOR control
      .xsw0_o            (),
      .xsw0_data_o       (),
      .xsw0_valid_o      (),
      .xsw0_ready_i      (1'b1),
      .xrd_ctx_o         (),
      .xrd_valid_o       (),
      .xrd_ready_i       (1'b0),
      .ro_i              ('0),
      .ro_data_i         ('0),
      .ro_valid_i        (1'b0),
      .ro_ready_o        ()
  );

  // Last-resort watchdog, above the test's own (which names what is pending).
  initial begin
    if (!$value$plusargs("name=%s", name)) name = "dma_unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    wait (dif.cycle >= max_cycles + 1000);
    dif.test_done = 1'b1;
    $display("IDN-TEST FAIL %s: watchdog at %0d cycles", name, max_cycles + 1000);
    $fatal(1, "watchdog");
  end

  // An assertion in the DUT stops the simulation: report it as a failure of the test.
  final begin
    if (!dif.test_done)
      $display("IDN-TEST FAIL %s: simulation ended before the test finished", name);
  end

  initial begin
    dma_test t;
    int unsigned seed;
    int unsigned skip;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "dma_prog";
    if (!$value$plusargs("name=%s", name)) name = "dma_unnamed";
    void'($urandom(seed));
    // +rand_skip=N: N draws before the test, a fixed shift of the test's random stream.
    if ($value$plusargs("rand_skip=%d", skip)) repeat (skip) void'($urandom());
    t = new(dif, name, test);
    t.run();
  end

endmodule

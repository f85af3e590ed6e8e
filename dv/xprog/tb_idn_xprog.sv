// tb_idn_xprog: testbench top of the XOR program-side cluster bench.
// Function: clock, interface, the DUT cluster (idn_dma, whose program path holds the XOR
//   stream 0 producer and the parity fill, and idn_xor_rdsel, which shares the engine's
//   context reads between the read-out unit and the fill), cycle counter and a last-resort
//   watchdog; runs the test +test=<test> as +name=<name> with the seed +seed=N (xprog_test).
//   The DMA's delivery path carries only releases of stopped tags: its AXI write, buffer read
//   and stream-1 outputs are checked to stay idle.
// Latency, handshakes: none.
module tb_idn_xprog;
  import xprog_tb_pkg::*;

  logic                  clk;
  string                 name;
  string                 test;
  longint unsigned       max_cycles;
  logic                  wr_req_valid;
  logic                  wr_dat_valid;
  logic                  bufr_req_valid;
  logic                  xsw1_valid;
  logic            [1:0] dma_xrd_ctx;

  idn_xprog_if xif (.clk(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The counter moves 3 time units after the edge, so reports made just after an edge see
  // the cycle of that edge.
  initial begin
    xif.cycle     = 0;
    xif.test_done = 1'b0;
  end
  always @(posedge clk) begin
    #3;
    xif.cycle <= xif.cycle + 1;
  end

  idn_dma #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .buf_req_t (buf_req_t),
      .buf_rsp_t (buf_rsp_t)
  ) u_dma (
      .clk_i             (clk),
      .rst_ni            (xif.rst_n),
      .rd_req_o          (xif.rd_req),
      .rd_req_valid_o    (xif.rd_req_valid),
      .rd_req_ready_i    (xif.rd_req_ready),
      .rd_dat_i          (xif.rd_dat),
      .rd_dat_valid_i    (xif.rd_dat_valid),
      .rd_dat_ready_o    (xif.rd_dat_ready),
      // Delivery side: no traffic in this bench
      .wr_req_o          (),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (1'b0),
      .wr_dat_o          (),
      .wr_dat_valid_o    (wr_dat_valid),
      .wr_dat_ready_i    (1'b0),
      .wr_rsp_i          ('0),
      .wr_rsp_valid_i    (1'b0),
      .wr_rsp_ready_o    (),
      .bufr_req_o        (),
      .bufr_req_valid_o  (bufr_req_valid),
      .bufr_req_ready_i  (1'b0),
      .bufr_rsp_i        ('0),
      .bufr_rsp_valid_i  (1'b0),
      .bufw_req_o        (xif.bufw_req),
      .bufw_req_valid_o  (xif.bufw_req_valid),
      .bufw_req_ready_i  (xif.bufw_req_ready),
      .bufw_rsp_i        ('0),
      .bufw_rsp_valid_i  (1'b0),
      .nxt_slot_o        (xif.nxt_slot),
      .nxt_valid_o       (xif.nxt_valid),
      .nxt_ready_i       (xif.nxt_ready),
      .nxt_rsp_i         (xif.nxt_rsp),
      .nxt_rsp_valid_i   (xif.nxt_rsp_valid),
      .free_o            (xif.free),
      .free_valid_o      (xif.free_valid),
      .free_ready_i      (xif.free_ready),
      .prog_fetch_i      (xif.prog_fetch),
      .prog_fetch_valid_i(xif.prog_fetch_valid),
      .prog_fetch_ready_o(xif.prog_fetch_ready),
      .enc_job_o         (xif.enc_job),
      .enc_job_valid_o   (xif.enc_job_valid),
      .enc_job_ready_i   (xif.enc_job_ready),
      .enc_done_i        (xif.enc_done),
      .enc_done_valid_i  (xif.enc_done_valid),
      .enc_done_ready_o  (xif.enc_done_ready),
      .prog_ready_tag_o  (xif.prog_ready_tag),
      .prog_ready_valid_o(xif.prog_ready_valid),
      .prog_ready_err_o  (xif.prog_ready_err),
      .deliver_i         (xif.deliver),
      .deliver_valid_i   (xif.deliver_valid),
      .deliver_ready_o   (xif.deliver_ready),
      .dma_ev_o          (xif.dma_ev),
      .dma_ev_valid_o    (xif.dma_ev_valid),
      .dma_ev_ready_i    (xif.dma_ev_ready),
      .sgl_tag_o         (xif.sgl_tag),
      .sgl_valid_o       (xif.sgl_valid),
      .sgl_ready_i       (xif.sgl_ready),
      .sgl_i             (xif.sgl),
      .sgl_valid_i       (xif.sgl_rsp_valid),
      .abort_valid_i     (xif.abort_valid),
      .abort_tag_i       (xif.abort_tag),
      .cmd_valid_i       (xif.cmd_valid),
      .cmd_tag_i         (xif.cmd_tag),
      .xsw1_o            (),
      .xsw1_data_o       (),
      .xsw1_valid_o      (xsw1_valid),
      .xsw1_ready_i      (1'b1),
      .xpoison_o         (xif.xpoison),
      .xpoison_valid_o   (xif.xpoison_valid),
      .xsw0_o            (xif.xsw0),
      .xsw0_data_o       (xif.xsw0_data),
      .xsw0_valid_o      (xif.xsw0_valid),
      .xsw0_ready_i      (xif.xsw0_ready),
      .xrd_ctx_o         (dma_xrd_ctx),
      .xrd_valid_o       (xif.rs_valid[1]),
      .xrd_ready_i       (xif.rs_ready[1]),
      .ro_i              (xif.ro),
      .ro_data_i         (xif.ro_data),
      .ro_valid_i        (xif.ro_valid_r[1]),
      .ro_ready_o        (xif.ro_ready_r[1])
  );
  assign xif.rs_ctx[1] = dma_xrd_ctx;

  idn_xor_rdsel #(
      .DEPTH(RDSEL_DEPTH)
  ) u_rdsel (
      .clk_i     (clk),
      .rst_ni    (xif.rst_n),
      .rd_ctx_i  (xif.rs_ctx),
      .rd_valid_i(xif.rs_valid),
      .rd_ready_o(xif.rs_ready),
      .rd_ctx_o  (xif.fe_ctx),
      .rd_valid_o(xif.fe_valid),
      .rd_ready_i(xif.fe_ready),
      .ro_last_i (xif.ro.last),
      .ro_valid_i(xif.ro_valid),
      .ro_ready_o(xif.ro_ready),
      .ro_valid_o(xif.ro_valid_r),
      .ro_ready_i(xif.ro_ready_r)
  );

  // The delivery path has no sector to deliver: none of these outputs may become valid.
  always @(posedge clk) begin
    if (xif.rst_n && (wr_req_valid || wr_dat_valid || bufr_req_valid || xsw1_valid)) begin
      $display("IDN-TEST FAIL %s: a delivery-path output is valid without a delivery", name);
      xif.test_done = 1'b1;
      $fatal(1, "delivery path");
    end
  end

  // Last-resort watchdog, above the test's own (which names what is pending).
  initial begin
    if (!$value$plusargs("name=%s", name)) name = "xprog_unnamed";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 600000;
    wait (xif.cycle >= max_cycles + 1000);
    xif.test_done = 1'b1;
    $display("IDN-TEST FAIL %s: watchdog at %0d cycles", name, max_cycles + 1000);
    $fatal(1, "watchdog");
  end

  // An assertion in the DUT stops the simulation: report it as a failure of the test.
  final begin
    if (!xif.test_done)
      $display("IDN-TEST FAIL %s: simulation ended before the test finished", name);
  end

  initial begin
    xprog_test   t;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "xprog_acc";
    if (!$value$plusargs("name=%s", name)) name = "xprog_unnamed";
    void'($urandom(seed));
    t = new(xif, name, test);
    t.run();
  end

endmodule

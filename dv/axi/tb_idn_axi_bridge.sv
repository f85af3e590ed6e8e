// tb_idn_axi_bridge: test of idn_axi_bridge between a 500 MHz host clock and a 400 MHz
// core clock.
// Function: the AXI master (core clock, two read and two write clients) drives the core
//   side of the bridge; the AXI slave memory model answers on the host side. Tests
//   (+test=): rand (random latency, ready and errors; reset of both domains under
//   traffic), tput (no back-pressure: the rate of each data channel is measured on the
//   host side against the core clock rate, 0.8 beats per host cycle). Every beat is
//   checked against the model's memory by the clients, and the memory image at the end.
// Latency, handshakes: host clock 2.0 ns, core clock 2.5 ns (time unit 1 ps, the
//   simulator default); watchdog of +cycles= host cycles.
module tb_idn_axi_bridge;
  import tb_axi_pkg::*;

  logic clk_core = 1'b0;
  logic clk_host = 1'b0;
  always #1250 clk_core = ~clk_core;
  always #1000 clk_host = ~clk_host;

  tb_axi_if vc (.clk(clk_core));
  tb_axi_if vh (.clk(clk_host));

  axi_req_t core_req;
  axi_rsp_t core_rsp;

  idn_axi_master #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t),
      .N_RD      (N_RD),
      .N_WR      (N_WR)
  ) u_master (
      .clk_i         (clk_core),
      .rst_ni        (vc.rst_n),
      .rd_req_i      (vc.rd_req),
      .rd_req_valid_i(vc.rd_req_valid),
      .rd_req_ready_o(vc.rd_req_ready),
      .rd_dat_o      (vc.rd_dat),
      .rd_dat_valid_o(vc.rd_dat_valid),
      .rd_dat_ready_i(vc.rd_dat_ready),
      .wr_req_i      (vc.wr_req),
      .wr_req_valid_i(vc.wr_req_valid),
      .wr_req_ready_o(vc.wr_req_ready),
      .wr_dat_i      (vc.wr_dat),
      .wr_dat_valid_i(vc.wr_dat_valid),
      .wr_dat_ready_o(vc.wr_dat_ready),
      .wr_rsp_o      (vc.wr_rsp),
      .wr_rsp_valid_o(vc.wr_rsp_valid),
      .wr_rsp_ready_i(vc.wr_rsp_ready),
      .axi_req_o     (core_req),
      .axi_rsp_i     (core_rsp)
  );

  idn_axi_bridge #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_host_i (clk_host),
      .rst_host_ni(vh.rst_n),
      .m_axi_req_o(vh.axi_req),
      .m_axi_rsp_i(vh.axi_rsp),
      .clk_core_i (clk_core),
      .rst_core_ni(vc.rst_n),
      .s_axi_req_i(core_req),
      .s_axi_rsp_o(core_rsp)
  );

  string           name;
  string           test;
  int unsigned     seed;
  int unsigned     max_cycles;
  longint unsigned cycle;
  knobs_t          k;
  tb_axi_mem       mem;
  tb_axi_rd_client rdc        [N_RD];
  tb_axi_wr_client wrc        [N_WR];

  function automatic void fail(string why);
    $display("IDN-TEST FAIL %s %s", name, why);
    $fatal(1, "test failed");
  endfunction

  always @(posedge clk_host) begin
    cycle++;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d host cycles", max_cycles));
  end

  // Both domains enter reset together (asynchronously) and leave it on their own clocks.
  task automatic reset();
    vc.rst_n = 1'b0;
    vh.rst_n = 1'b0;
    repeat (4) @(posedge clk_core);
    fork
      @(posedge clk_core) vc.rst_n <= 1'b1;
      @(posedge clk_host) vh.rst_n <= 1'b1;
    join
  endtask

  function automatic bit all_done();
    bit d;
    d = 1;
    foreach (rdc[i]) d &= (rdc[i].n_done == rdc[i].n_req);
    foreach (wrc[i]) d &= (wrc[i].n_done == wrc[i].n_req);
    return d;
  endfunction

  task automatic wait_done();
    while (!all_done()) @(posedge clk_core);
    repeat (40) @(posedge clk_core);
  endtask

  initial begin
    int unsigned     n;
    longint unsigned ref_ar;
    longint unsigned ref_aw;
    if (!$value$plusargs("name=%s", name)) name = "axi_bridge";
    if (!$value$plusargs("test=%s", test)) test = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 500000;
    void'($urandom(seed));
    k = '{
        lat_min: 2,
        lat_max: 60,
        ready_pct: 70,
        cli_ready_pct: 70,
        cli_valid_pct: 70,
        err_en: 1'b1,
        interleave: 1'b1
    };
    n = 120;
    if (test == "tput") begin
      k = '{
          lat_min: 4,
          lat_max: 4,
          ready_pct: 100,
          cli_ready_pct: 100,
          cli_valid_pct: 100,
          err_en: 1'b0,
          interleave: 1'b0
      };
      n = (CFG.AXI_DW >= 512) ? 200 : 40;
    end
    vc.rd_req_valid = '0;
    vc.wr_req_valid = '0;
    vc.wr_dat_valid = '0;
    vc.rd_dat_ready = '0;
    vc.wr_rsp_ready = '0;
    vh.axi_rsp      = '0;
    mem             = new(vh, k, name);
    foreach (rdc[i]) begin
      rdc[i] = new(
          vc,
          mem,
          k,
          i,
          (test == "tput") ? tb_axi_rd_client::MODE_LONG : tb_axi_rd_client::MODE_RANDOM,
          n
      );
    end
    foreach (wrc[i]) wrc[i] = new(vc, mem, k, i, (test == "tput") ? 2 : 0, n);
    if (test == "tput") foreach (wrc[i]) wrc[i].n_req = 0;
    fork
      mem.run();
    join_none
    foreach (rdc[i]) begin
      automatic int j = i;
      fork
        rdc[j].run();
      join_none
    end
    foreach (wrc[i]) begin
      automatic int j = i;
      fork
        wrc[j].run();
      join_none
    end
    reset();
    if (test == "rand") begin
      repeat (3000) @(posedge clk_core);
      if (all_done()) fail("traffic ended before the reset under traffic");
      reset();
      wait_done();
    end else begin
      real r_rate;
      real w_rate;
      wait_done();
      r_rate = real'(mem.n_r) / real'(mem.t_last_r - mem.t_first_r + 1);
      foreach (wrc[i]) wrc[i].n_req = n;
      wait_done();
      w_rate = real'(mem.n_w) / real'(mem.t_last_w - mem.t_first_w + 1);
      $display("axi bridge throughput (host cycles): R %0.3f, W %0.3f beats/cycle", r_rate, w_rate);
      // The core side moves at most 0.8 beats per host cycle.
      if (r_rate < 0.75) fail($sformatf("read rate %0.3f beats per host cycle", r_rate));
      if (w_rate < 0.75) fail($sformatf("write rate %0.3f beats per host cycle", w_rate));
    end
    ref_ar = 0;
    ref_aw = 0;
    foreach (rdc[i]) ref_ar += rdc[i].ref_nb;
    foreach (wrc[i]) ref_aw += wrc[i].ref_nb;
    if (mem.n_ar != ref_ar) fail($sformatf("%0d AR bursts, reference %0d", mem.n_ar, ref_ar));
    if (mem.n_aw != ref_aw) fail($sformatf("%0d AW bursts, reference %0d", mem.n_aw, ref_aw));
    foreach (wrc[i]) wrc[i].check_mem();
    if (mem.rd_out != 0 || mem.wr_out != 0) fail("transactions left outstanding");
    $display("axi bridge %s: %0d AR, %0d AW, %0d R beats, %0d W beats", test, mem.n_ar, mem.n_aw,
             mem.n_r, mem.n_w);
    $display("IDN-TEST PASS %s", name);
    $finish;
  end
endmodule

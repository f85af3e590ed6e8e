// tb_idn_axi_master: unit test of idn_axi_master against an AXI slave memory model.
// Function: two read and two write clients drive the master; the slave model answers
//   with random latency and ready, out of order across IDs, with interleaved read data
//   and error pages. Tests (+test=): rand (random traffic, back-pressure, errors, reset
//   under traffic), pool (long latency: the ID pools must fill to 32 reads and 16
//   writes and never beyond), split (4 KiB and 256-beat splitting: burst counts against
//   the reference rule), tput (no back-pressure: R and W beats per cycle measured).
//   Expected data come from the model's memory and the reference functions.
// Latency, handshakes: core clock 2.5 ns; watchdog of +cycles= (default 400000) cycles.

module tb_idn_axi_master;
  import tb_axi_pkg::*;

  logic clk = 1'b0;
  // Time unit 1 ps (the simulator default): core clock period 2,500 ps.
  always #1250 clk = ~clk;

  tb_axi_if vif (.clk(clk));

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
  ) dut (
      .clk_i         (clk),
      .rst_ni        (vif.rst_n),
      .rd_req_i      (vif.rd_req),
      .rd_req_valid_i(vif.rd_req_valid),
      .rd_req_ready_o(vif.rd_req_ready),
      .rd_dat_o      (vif.rd_dat),
      .rd_dat_valid_o(vif.rd_dat_valid),
      .rd_dat_ready_i(vif.rd_dat_ready),
      .wr_req_i      (vif.wr_req),
      .wr_req_valid_i(vif.wr_req_valid),
      .wr_req_ready_o(vif.wr_req_ready),
      .wr_dat_i      (vif.wr_dat),
      .wr_dat_valid_i(vif.wr_dat_valid),
      .wr_dat_ready_o(vif.wr_dat_ready),
      .wr_rsp_o      (vif.wr_rsp),
      .wr_rsp_valid_o(vif.wr_rsp_valid),
      .wr_rsp_ready_i(vif.wr_rsp_ready),
      .axi_req_o     (vif.axi_req),
      .axi_rsp_i     (vif.axi_rsp)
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

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
  end

  task automatic reset(int unsigned n);
    vif.rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    vif.rst_n <= 1'b1;
  endtask

  function automatic bit all_done();
    bit d;
    d = 1;
    foreach (rdc[i]) d &= (rdc[i].n_done == rdc[i].n_req);
    foreach (wrc[i]) d &= (wrc[i].n_done == wrc[i].n_req);
    return d;
  endfunction

  task automatic wait_done();
    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  initial begin
    int unsigned nr;
    int unsigned nw;
    int unsigned rmode;
    int unsigned wmode;
    longint unsigned ref_ar;
    longint unsigned ref_aw;
    if (!$value$plusargs("name=%s", name)) name = "axi_master";
    if (!$value$plusargs("test=%s", test)) test = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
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
    nr = 150;
    nw = 150;
    rmode = 0;
    wmode = 0;
    case (test)
      "pool": begin
        k = '{
            lat_min: 300,
            lat_max: 400,
            ready_pct: 100,
            cli_ready_pct: 100,
            cli_valid_pct: 100,
            err_en: 1'b0,
            interleave: 1'b0
        };
        nr = 200;
        nw = 120;
        rmode = 1;
        wmode = 1;
      end
      "split": begin
        k.err_en = 1'b0;
        nr = 200;
        nw = 200;
      end
      "tput": begin
        k = '{
            lat_min: 4,
            lat_max: 4,
            ready_pct: 100,
            cli_ready_pct: 100,
            cli_valid_pct: 100,
            err_en: 1'b0,
            interleave: 1'b0
        };
        nr = (CFG.AXI_DW >= 512) ? 200 : 40;
        nw = nr;
        rmode = 2;
        wmode = 2;
      end
      default: ;
    endcase
    vif.rst_n        = 1'b0;
    vif.rd_req_valid = '0;
    vif.wr_req_valid = '0;
    vif.wr_dat_valid = '0;
    vif.rd_dat_ready = '0;
    vif.wr_rsp_ready = '0;
    vif.axi_rsp      = '0;
    mem              = new(vif, k, name);
    foreach (rdc[i]) begin
      rdc[i] = new(vif, mem, k, i, tb_axi_rd_client::mode_e'(rmode), (test == "tput") ? 0 : nr);
    end
    foreach (wrc[i]) wrc[i] = new(vif, mem, k, i, wmode, nw);
    if (test == "tput") begin
      // Reads alone first, then writes alone, so each rate is measured on its own.
      foreach (wrc[i]) wrc[i].n_req = 0;
      foreach (rdc[i]) rdc[i].n_req = nr;
    end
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
    reset(5);

    if (test == "rand") begin
      // Reset under traffic: the master and the model restart together, then full traffic.
      repeat (3000) @(posedge clk);
      if (all_done()) fail("traffic ended before the reset under traffic");
      reset(3);
    end

    if (test == "tput") begin
      longint unsigned r_beats;
      longint unsigned w_beats;
      real             r_rate;
      real             w_rate;
      wait_done();
      r_beats = mem.n_r;
      r_rate  = real'(r_beats) / real'(mem.t_last_r - mem.t_first_r + 1);
      foreach (wrc[i]) wrc[i].n_req = nw;
      wait_done();
      w_beats = mem.n_w;
      w_rate  = real'(w_beats) / real'(mem.t_last_w - mem.t_first_w + 1);
      $display("axi master throughput: R %0d beats at %0.3f beats/cycle, W %0d beats at %0.3f",
               r_beats, r_rate, w_beats, w_rate);
      if (r_rate < 0.95) fail($sformatf("read rate %0.3f beats/cycle below 0.95", r_rate));
      if (w_rate < 0.95) fail($sformatf("write rate %0.3f beats/cycle below 0.95", w_rate));
    end else begin
      wait_done();
    end

    // Reference burst counts, the pools and the memory image.
    ref_ar = 0;
    ref_aw = 0;
    foreach (rdc[i]) ref_ar += rdc[i].ref_nb;
    foreach (wrc[i]) ref_aw += wrc[i].ref_nb;
    if (mem.n_ar != ref_ar) fail($sformatf("%0d AR bursts, reference %0d", mem.n_ar, ref_ar));
    if (mem.n_aw != ref_aw) fail($sformatf("%0d AW bursts, reference %0d", mem.n_aw, ref_aw));
    foreach (wrc[i]) wrc[i].check_mem();
    if (mem.rd_out != 0 || mem.wr_out != 0) fail("transactions left outstanding");
    if (test == "pool") begin
      if (mem.rd_out_max != CFG.AXI_MAX_RD) begin
        fail($sformatf(
             "read pool reached %0d outstanding, expected %0d", mem.rd_out_max, CFG.AXI_MAX_RD));
      end
      if (mem.wr_out_max != CFG.AXI_MAX_WR) begin
        fail($sformatf(
             "write pool reached %0d outstanding, expected %0d", mem.wr_out_max, CFG.AXI_MAX_WR));
      end
    end
    if ((test == "rand") && (k.err_en)) begin
      int unsigned eb;
      int unsigned ew;
      eb = 0;
      ew = 0;
      foreach (rdc[i]) eb += rdc[i].n_err_beats;
      foreach (wrc[i]) ew += wrc[i].n_err;
      if (eb == 0 || ew == 0) fail("no error response was exercised");
    end
    $display("axi master %s: %0d AR, %0d AW, %0d R beats, %0d W beats, max outstanding %0d/%0d",
             test, mem.n_ar, mem.n_aw, mem.n_r, mem.n_w, mem.rd_out_max, mem.wr_out_max);
    $display("IDN-TEST PASS %s", name);
    $finish;
  end
endmodule

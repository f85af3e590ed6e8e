// tb_idn_lane: testbench top of the codec lane.
// Function: clock, reset, the lane with the configuration's types, and the test object.
//   Plusargs: +name=<test> +seed=<n> +mode=single|mix|rate|reset +t=<t> (single, rate)
//   +vecdir=<folder> (default dv/tests/cases) +cycles=<watchdog limit>.
`include "idn_typedefs.svh"

module tb_idn_lane;
  import lane_tb_pkg::*;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  `IDN_TYPEDEFS(CFG)

  logic clk;
  logic rst_n;

  lane_if vif (
      .clk  (clk),
      .rst_n(rst_n)
  );

  idn_lane #(
      .CFG      (CFG),
      .buf_req_t(buf_req_t),
      .buf_rsp_t(buf_rsp_t),
      .syn_job_t(syn_job_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_i           (vif.job),
      .job_valid_i     (vif.job_valid),
      .job_ready_o     (vif.job_ready),
      .idle_o          (),
      .ahead_o         (),
      .deep_o          (),
      .buf_req_o       (vif.buf_req),
      .buf_req_valid_o (vif.buf_req_valid),
      .buf_req_ready_i (vif.buf_req_ready),
      .buf_rsp_i       (vif.buf_rsp),
      .buf_rsp_valid_i (vif.buf_rsp_valid),
      .syn_o           (vif.syn),
      .syn_valid_o     (vif.syn_valid),
      .syn_ready_i     (vif.syn_ready),
      .enc_done_o      (vif.enc_done),
      .enc_done_valid_o(vif.enc_done_valid),
      .enc_done_ready_i(vif.enc_done_ready)
  );

  assign vif.probe_last_blk = dut.b_go && dut.b_last_q;

  // +debug: a trace line per cycle of the lane's main handshakes.
  bit debug;
  initial debug = $test$plusargs("debug");
  always @(negedge clk) begin
    if (debug && rst_n) begin
      $display({"%0t job %b/%b req %b/%b we %b w %0d rsp %b unit %b/%b b %b e1 %b m %b tok %b",
                " syn %b/%b enc %b"}, $time, vif.job_valid, vif.job_ready, vif.buf_req_valid,
                 vif.buf_req_ready, vif.buf_req.we, vif.buf_req.word, vif.buf_rsp_valid,
                 dut.unit_valid, dut.unit_ready, dut.b_v_q, dut.u_enc.e1_v_q, dut.u_enc.m_v_q,
                 dut.tok_busy, vif.syn_valid, vif.syn_ready, vif.enc_done_valid);
      $display("   resv %0d wf %0d usev %b ucnt %0d units %0d rdv %b wp %0d rp %0d up %0d n %0d",
               dut.u_rd.resv_q, dut.u_rd.wf_count, dut.use_job_valid, dut.u_rd.ucnt_q,
               dut.use_job_units, dut.rd_job_valid, dut.jq_wp_q, dut.jq_rp_q, dut.jq_up_q,
               dut.jq_n_q);
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    lane_test tst;
    string    name;
    string    mode;
    string    vecdir;
    int       seed;
    int       tsel;
    int       limit;
    int       ts     [$];
    int       njobs;
    longint   n;
    if (!$value$plusargs("name=%s", name)) name = "lane";
    if (!$value$plusargs("mode=%s", mode)) mode = "single";
    if (!$value$plusargs("vecdir=%s", vecdir)) vecdir = "dv/tests/cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", limit)) limit = 400000;
    if (!$value$plusargs("jobs=%d", njobs)) njobs = 40;
    void'($urandom(seed));
    if (mode == "mix" || mode == "reset") begin
      if (CFG.GF_M == 14 || CFG.GF_M == 15) ts = '{4, 17, 40, 72};
      else ts = '{4, 8};
    end else begin
      if (!$value$plusargs("t=%d", tsel)) tsel = CFG.T_MIN;
      ts = '{tsel};
    end
    tst = new(vif, name, (mode == "reset") ? "mix" : mode);
    tst.bufm = new(vif, 3, (mode == "rate") ? 100 : 60);
    tst.ready_pct = (mode == "rate") ? 100 : 70;
    tst.long_stalls = (mode == "mix" || mode == "reset");
    tst.load(vecdir, ts);
    tst.build(ts, njobs);
    rst_n = 1'b0;
    vif.job_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    fork
      tst.bufm.run();
      tst.monitor();
      tst.latency();
      tst.drive();
    join_none
    if (mode == "reset") begin
      // Reset in the middle of the traffic, then the whole job list once more.
      repeat ($urandom_range(800, 400)) @(posedge clk);
      tst.abort = 1'b1;
      @(negedge clk);
      rst_n = 1'b0;
      vif.job_valid = 1'b0;
      tst.flush();
      repeat (3) @(negedge clk);
      tst.flush();
      rst_n = 1'b1;
      tst.abort = 1'b0;
      $display("lane %s: reset under traffic done, running the job list again", name);
      fork
        tst.drive();
      join_none
    end
    n = 0;
    while ((tst.n_dec + tst.n_enc) < tst.jobs.size()) begin
      @(posedge clk);
      n++;
      if (n > limit) begin
        $display("IDN-TEST FAIL %s watchdog: %0d of %0d jobs done after %0d cycles", name,
                 tst.n_dec + tst.n_enc, tst.jobs.size(), n);
        $fatal(1, "watchdog");
      end
    end
    repeat (5) @(posedge clk);
    $display("lane %s: %0d decode and %0d encode jobs checked in %0d cycles", name, tst.n_dec,
             tst.n_enc, n);
    $display("lane %s: latency last block to syn_valid <= %0d cycles, last word response to", name,
             tst.lat_blk_max - 1);
    $display("lane %s:   syn_valid <= %0d cycles", name, tst.lat_word_max);
    if (mode == "rate") begin
      real dec_cps;
      real enc_cps;
      int  t;
      int  area;
      int  dec_blk;
      int  enc_blk;
      t       = ts[0];
      area    = idn_pkg::idn_area_bytes(CFG, t);
      dec_blk = (area + CFG.LANE_W / 8 - 1) / (CFG.LANE_W / 8);
      // Message blocks: data, tag and CRC; one more with a degree deficit (t >= 65 in
      // GF(2^14), where M_129 has degree 7).
      enc_blk = (CFG.SECTOR_BYTES + 8) / (CFG.LANE_W / 8) + ((CFG.GF_M == 14 && t >= 65) ? 1 : 0);
      dec_cps = tst.per_sector(tst.dec_acc_cyc);
      enc_cps = tst.per_sector(tst.enc_acc_cyc);
      $display("lane %s: t %0d decode %0.2f cycles per sector (%0d blocks), encode %0.2f", name, t,
               dec_cps, dec_blk, enc_cps);
      if (dec_cps > real'(dec_blk) + 0.01) begin
        $display("IDN-TEST FAIL %s decode rate %0.2f cycles per sector, %0d blocks", name, dec_cps,
                 dec_blk);
        $fatal(1, "rate");
      end
      if (enc_cps > real'(enc_blk) + 0.01) begin
        $display("IDN-TEST FAIL %s encode rate %0.2f cycles per sector, %0d blocks", name, enc_cps,
                 enc_blk);
        $fatal(1, "rate");
      end
      if (tst.lat_blk_max - 1 > 6) begin
        $display("IDN-TEST FAIL %s syndrome latency %0d", name, tst.lat_blk_max - 1);
        $fatal(1, "latency");
      end
    end
    $display("IDN-TEST PASS %s", name);
    $finish;
  end
endmodule

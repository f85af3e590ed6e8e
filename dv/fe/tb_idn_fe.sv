// tb_idn_fe: unit test of the front end (idn_fe).
// Function: a host memory model on the AXI client ports, a firmware model that posts
//   descriptors and reads the completion rings, and a scheduler/DMA/recovery stub that
//   checks commands and scatter lists and requests completions. Tests (+test=):
//   rand (valid and invalid descriptors on four rings, random latency, ready, credit
//   delays, CQ polling delays), wrr (weights 8:4:2:1, all rings backlogged: command
//   shares measured), prefetch (first bursts: PREFETCH descriptors, 4 KiB cut, ring end),
//   tagbusy (a descriptor reusing a busy tag on the same and on another ring), credit (a
//   die held full: its ring waits, another ring goes on), cqfull (a completion ring not
//   read: it fills and holds only its own completions), fetcherr (SLVERR on a fetch: the
//   ring stops, restart, nothing lost), cqerr (completion write error: the CQ stops,
//   restart: the failed entry is written again, nothing lost), reset (reset with traffic
//   in flight, then clean traffic), reg (bandwidth regulators: tb_fe_reg_test), xor (XOR
//   control: accumulates, parity programs, read-outs and invalid XOR bytes on four rings,
//   against an engine and read-out model: registration order, the per-context wait, the
//   hold of later accumulates), xor_abort (the xor traffic with aborts of waiters: one in its
//   aside slot leaves at once marked aborted and unlocks its context at its completion;
//   parity programs that complete without a read, as when cut while queued, unlock their
//   context at their completion request), cb (copyback: tb_fe_cb_test), cbfair,
//   cbfair_rand and cbfair_w (fairness of the copyback credit hold: tb_fe_cbfair_test,
//   tb_fe_cbfair_rand_test, tb_fe_cbfair_w_test). Every test ends with all descriptors
//   resolved, all tags free, the ring heads at the tails and completion events matching
//   the completions read.
// Latency, handshakes: core clock 2.5 ns (time unit 1 ps); watchdog +cycles=.
module tb_idn_fe;
  import idn_pkg::*;
  import tb_fe_pkg::*;

  logic clk = 1'b0;
  always #1250 clk = ~clk;

  tb_fe_if vif (.clk(clk));

  idn_fe #(
      .CFG       (CFG),
      .mem_req_t (mem_req_t),
      .mem_rdat_t(mem_rdat_t),
      .mem_wdat_t(mem_wdat_t),
      .mem_wrsp_t(mem_wrsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (vif.rst_n),
      .rd_req_o       (vif.rd_req),
      .rd_req_valid_o (vif.rd_req_valid),
      .rd_req_ready_i (vif.rd_req_ready),
      .rd_dat_i       (vif.rd_dat),
      .rd_dat_valid_i (vif.rd_dat_valid),
      .rd_dat_ready_o (vif.rd_dat_ready),
      .wr_req_o       (vif.wr_req),
      .wr_req_valid_o (vif.wr_req_valid),
      .wr_req_ready_i (vif.wr_req_ready),
      .wr_dat_o       (vif.wr_dat),
      .wr_dat_valid_o (vif.wr_dat_valid),
      .wr_dat_ready_i (vif.wr_dat_ready),
      .wr_rsp_i       (vif.wr_rsp),
      .wr_rsp_valid_i (vif.wr_rsp_valid),
      .wr_rsp_ready_o (vif.wr_rsp_ready),
      .ctl_i          (vif.ctl),
      .fetch_en_i     (vif.fetch_en),
      .ring_regs_i    (vif.ring_regs),
      .ring_stat_o    (vif.ring_stat),
      .cmd_o          (vif.cmd),
      .cmd_valid_o    (vif.cmd_valid),
      .cmd_credit_i   (vif.cmd_credit),
      .cpl_req_i      (vif.cpl_req),
      .cpl_req_valid_i(vif.cpl_req_valid),
      .cpl_req_ready_o(vif.cpl_req_ready),
      .sgl_tag_i      (vif.sgl_tag),
      .sgl_valid_i    (vif.sgl_valid),
      .sgl_ready_o    (vif.sgl_ready),
      .sgl_o          (vif.sgl),
      .sgl_valid_o    (vif.sgl_rvalid),
      .abort_valid_i  (vif.abort_valid),
      .abort_tag_i    (vif.abort_tag),
      .err_ev_o       (vif.err_ev),
      .err_ev_valid_o (vif.err_ev_valid),
      .cpl_ev_o       (vif.cpl_ev),
      .cpl_ev_valid_o (vif.cpl_ev_valid),
      .busy_o         (vif.busy),
      .xcmd_o         (vif.xcmd),
      .xcmd_valid_o   (vif.xcmd_valid),
      .xcmd_ready_i   (vif.xcmd_ready),
      .xst_i          (vif.xst),
      .xrd_ctx_i      (vif.xrd_ctx),
      .xrd_valid_i    (vif.xrd_valid),
      .xrd_ready_o    (vif.xrd_ready),
      .xro_o          (vif.xro),
      .xro_valid_o    (vif.xro_valid),
      .xro_ready_i    (vif.xro_ready)
  );

  // XOR engine model's ready (the interface chapter): an accumulate without clear may be
  // taken at any count, a clear or read-out only at count zero; xrdy_rand adds stalls.
  assign vif.xcmd_ready = vif.xrdy_rand && (((vif.xcmd.op == IDN_XOR_ACC) && !vif.xcmd.clear) ||
                                            vif.xst[(XN>1)?vif.xcmd.ctx:0].cnt_zero);

  string           name;
  string           test;
  int unsigned     seed;
  int unsigned     max_cycles;
  longint unsigned cycle;
  tb_fe_host       host;
  tb_fe_fw         fw;
  tb_fe_sched      sch;
  int unsigned     ev_cnt     [int unsigned];
  bit              posting;

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) tb_fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (vif.rst_n && vif.cpl_ev_valid) begin
      automatic int unsigned key = {vif.cpl_ev.irq, vif.cpl_ev.cls[1:0], vif.cpl_ev.err};
      if (vif.cpl_ev.cls > 3) tb_fail("completion event class out of range");
      ev_cnt[key] = ev_cnt.exists(key) ? ev_cnt[key] + 1 : 1;
    end
  end

  // Coverage count of the XOR ordering holds (a ring waiting on an XOR rule of the
  // dispatch); the expected behaviour is checked by the engine model, this only shows
  // that the test reaches the case.
  int unsigned n_xhold_dut;
  always @(posedge clk) if (vif.rst_n && dut.u_disp.act_xhold) n_xhold_dut++;

  // Aborts of random tags: the front end keeps every tag until its completion. With
  // ab_waiters (xor_abort) most aborts name a posted parity program or read-out not yet
  // sent out.
  bit ab_waiters;
  always @(posedge clk) begin
    int unsigned wt[$];
    wt.delete();
    vif.abort_valid <= vif.rst_n && ($urandom_range(ab_waiters ? 7 : 199) == 0);
    vif.abort_tag   <= 8'($urandom());
    if (ab_waiters && fw != null) begin
      foreach (fw.rec[t]) begin
        if (!fw.rec[t].invalid && !fw.rec[t].dispatched && is_xwait(fw.rec[t].d)) wt.push_back(t);
      end
      if (wt.size() > 0 && $urandom_range(3) != 0)
        vif.abort_tag <= 8'(wt[$urandom_range(wt.size()-1)]);
    end
  end

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Post n descriptors on the rings in rmask (random ring each time), as room and tags
  // allow; die < 0 picks a random die; valid_only keeps every descriptor valid.
  task automatic post_n(int unsigned n, int unsigned rmask, int die = -1, int gap = 3);
    int unsigned done;
    done = 0;
    while (done < n) begin
      int unsigned r;
      r = $urandom_range(NSQ - 1);
      if (rmask[r] && fw.post_random(r, die)) done++;
      if (gap > 0) wait_cycles($urandom_range(gap));
      else if (done % 4 == 0) wait_cycles(1);
    end
  endtask

  task automatic wait_quiet(int unsigned limit = 200000);
    int unsigned n;
    n = 0;
    while (fw.rec.size() > 0 || host.exp_err.size() > 0 || !sch.idle()) begin
      wait_cycles(1);
      n++;
      if (n > limit) begin
        tb_fail($sformatf(
                "not resolved: %0d descriptors open, %0d error events expected",
                fw.rec.size(),
                host.exp_err.size()
                ));
      end
    end
    wait_cycles(50);
  endtask

  task automatic final_checks();
    int unsigned n_ev;
    if (vif.busy) tb_fail("busy with no command open");
    for (int r = 0; r < NSQ; r++) begin
      if (vif.ring_stat[r].sq_head != 16'(fw.tail[r])) begin
        tb_fail($sformatf("SQ %0d head %0d, tail %0d", r, vif.ring_stat[r].sq_head, fw.tail[r]));
      end
      if (vif.ring_stat[r].cq_tail != 16'(fw.cq_head[r])) begin
        tb_fail($sformatf(
                "CQ %0d tail %0d, firmware head %0d", r, vif.ring_stat[r].cq_tail, fw.cq_head[r]));
      end
    end
    n_ev = 0;
    foreach (ev_cnt[k]) n_ev += ev_cnt[k];
    foreach (fw.cpl_cnt[k]) begin
      if (!ev_cnt.exists(k) || ev_cnt[k] != fw.cpl_cnt[k]) begin
        tb_fail($sformatf(
                "completion events of kind %0h: %0d, completions %0d",
                k,
                ev_cnt.exists(
                    k
                ) ? ev_cnt[k] : 0,
                fw.cpl_cnt[k]
                ));
      end
    end
    if (n_ev != fw.n_cpl)
      tb_fail($sformatf("%0d completion events, %0d completions", n_ev, fw.n_cpl));
  endtask

  initial begin
    int unsigned sq_l[NSQ];
    int unsigned cq_l[NSQ];
    int unsigned w[NSQ];
    if (!$value$plusargs("name=%s", name)) name = "fe";
    if (!$value$plusargs("test=%s", test)) test = "rand";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 1000000;
    test_name = name;
    void'($urandom(seed));
    vif.rst_n         = 1'b0;
    vif.fetch_en      = 1'b0;
    vif.ctl           = '0;
    vif.ctl.page_bits = 4'(PAGE_BITS);
    vif.cmd_credit    = '0;
    vif.cpl_req_valid = 1'b0;
    vif.sgl_valid     = 1'b0;
    vif.rd_req_ready  = 1'b0;
    vif.rd_dat_valid  = 1'b0;
    vif.wr_req_ready  = 1'b0;
    vif.wr_dat_ready  = 1'b0;
    vif.wr_rsp_valid  = 1'b0;
    vif.xrdy_rand     = 1'b0;
    vif.xrd_valid     = 1'b0;
    vif.xrd_ctx       = '0;
    vif.xro_ready     = 1'b0;
    vif.xst           = '0;
    host              = new(vif);
    fw                = new(vif, host);
    sch               = new(vif, fw);
    foreach (sq_l[r]) begin
      sq_l[r] = 3 + $urandom_range(3);
      cq_l[r] = 3 + $urandom_range(2);
      w[r]    = 1 + $urandom_range(7);
    end
    case (test)
      "wrr": begin
        w = '{8, 4, 2, 1};
        foreach (sq_l[r]) begin
          sq_l[r] = 8;
          cq_l[r] = 8;
        end
        host.lat_min   = 2;
        host.lat_max   = 4;
        host.ready_pct = 100;
        sch.dly_min    = 0;
        sch.dly_max    = 1;
        sch.req_pct    = 100;
        fw.invalid_pct = 0;
      end
      "prefetch": begin
        sq_l = '{6, 3, 5, 5};
        fw.invalid_pct = 0;
      end
      "cqfull": cq_l[0] = 2;
      "cb": begin
        // Ring 0 of weight 1 against three rings of weight 8 (the credit hold's bound).
        w = '{1, 8, 8, 8};
        foreach (sq_l[r]) sq_l[r] = 5;
      end
      "cbfair", "cbfair_rand", "cbfair_w": begin
        // Equal weights (the random test draws its own per round); rings of 32 entries.
        w = '{1, 1, 1, 1};
        foreach (sq_l[r]) sq_l[r] = 5;
        sch.dly_min = 0;
        sch.dly_max = 4;
      end
      "reg": begin
        w = '{1, 1, 1, 1};
        foreach (sq_l[r]) begin
          sq_l[r] = 6;
          cq_l[r] = 6;
        end
        host.lat_min   = 2;
        host.lat_max   = 8;
        sch.dly_min    = 0;
        sch.dly_max    = 2;
        sch.req_pct    = 100;
        fw.invalid_pct = 0;
      end
      default:  ;
    endcase
    fw.setup(sq_l, cq_l, w);
    fw.program_regs();
    fork
      host.run();
      fw.run();
      sch.run();
    join_none
    wait_cycles(5);
    vif.rst_n <= 1'b1;
    wait_cycles(5);

    case (test)
      "rand": begin
        fw.cq_lag = 3;
        vif.fetch_en <= 1'b1;
        post_n(600, 4'hF);
        wait_quiet();
      end
      "wrr": begin
        // Keep every ring backlogged and measure the command shares.
        int unsigned cnt  [NSQ];
        int unsigned tot;
        int unsigned wsum;
        vif.fetch_en <= 1'b1;
        fork
          begin
            // Each ring may hold a quarter of the tags, so every ring stays backlogged.
            fw.ring_quota = CFG.NUM_TAGS / NSQ;
            while (sch.n_cmd < 1200) begin
              for (int r = 0; r < NSQ; r++) void'(fw.post_random(r));
              wait_cycles(1);
            end
          end
        join
        foreach (cnt[r]) cnt[r] = 0;
        // Skip the start; count a window with all rings competing.
        for (int i = 100; i < 1100; i++) cnt[sch.disp_log[i]]++;
        tot  = 1000;
        wsum = 15;
        $display("fe wrr: command shares %0d %0d %0d %0d of %0d (weights 8 4 2 1)", cnt[0], cnt[1],
                 cnt[2], cnt[3], tot);
        $display("fe wrr: descriptors fetched %0d %0d %0d %0d", host.n_fdesc[0], host.n_fdesc[1],
                 host.n_fdesc[2], host.n_fdesc[3]);
        for (int r = 0; r < NSQ; r++) begin
          real share;
          real want;
          share = real'(cnt[r]) / real'(tot);
          want  = real'(w[r]) / real'(wsum);
          if (share < 0.75 * want || share > 1.25 * want) begin
            tb_fail($sformatf("ring %0d share %0.3f, weight share %0.3f", r, share, want));
          end
        end
        wait_quiet();
      end
      "prefetch": begin
        // Ring 0: a backlog at once gives a full first burst. Ring 3 starts 128 bytes below
        // a 4 KiB boundary: its first burst holds two descriptors.
        for (int i = 0; i < 3 * CFG.PREFETCH; i++) void'(fw.post_random(0));
        for (int i = 0; i < CFG.PREFETCH; i++) void'(fw.post_random(3));
        // Ring 1 (eight entries): five, then six more across the end of the ring.
        for (int i = 0; i < 5; i++) void'(fw.post_random(1));
        vif.fetch_en <= 1'b1;
        wait_quiet();
        for (int i = 0; i < 6; i++) void'(fw.post_random(1));
        post_n(60, 4'b0100);
        wait_quiet();
        if (host.first_burst[0] != CFG.PREFETCH) begin
          tb_fail($sformatf("first burst of ring 0: %0d descriptors", host.first_burst[0]));
        end
        if (host.first_burst[3] != 2) begin
          tb_fail($sformatf("first burst of ring 3: %0d descriptors", host.first_burst[3]));
        end
        if (host.max_burst != CFG.PREFETCH) tb_fail("no burst of PREFETCH descriptors");
        $display("fe prefetch: bursts %0d fetches for %0d descriptors on ring 0", host.n_fetch[0],
                 host.n_fdesc[0]);
      end
      "tagbusy": begin
        idn_desc_t   d;
        int unsigned t;
        vif.fetch_en <= 1'b1;
        sch.hold_die = 0;
        t = fw.take_tag();
        fw.post(0, fw.gen_valid(t, 0));
        // Same tag behind it on the same ring, and on another ring once it is dispatched.
        d = fw.gen_valid(t, 1);
        fw.post(0, d, 1);
        while (!fw.rec[t].dispatched) wait_cycles(1);
        d = fw.gen_valid(t, 2);
        fw.post(1, d, 1);
        post_n(20, 4'b1110, -1, 2);
        while (host.exp_err.size() > 0) wait_cycles(1);
        if (fw.n_busy_ev != 2) tb_fail("two tag busy events expected");
        wait_cycles(200);
        sch.hold_die = -1;
        wait_quiet();
        // The tag is free again after its completion.
        fw.free_tags.delete();
        fw.free_tags.push_back(t);
        fw.post(2, fw.gen_valid(fw.take_tag()));
        for (int u = 0; u < CFG.NUM_TAGS; u++) if (u != t) fw.free_tags.push_back(u);
        wait_quiet();
      end
      "credit": begin
        int unsigned n1;
        vif.fetch_en <= 1'b1;
        sch.hold_die = 0;
        n1 = (CFG.NUM_TAGS > 64) ? 40 : 6;
        for (int i = 0; i < CFG.DIE_Q_DEPTH + 3; i++) begin
          while (!fw.post_random(0, 0)) wait_cycles(1);
        end
        for (int i = 0; i < n1; i++) begin
          while (!fw.post_random(1, 1 + $urandom_range(NDIES - 2))) wait_cycles(1);
        end
        while (fw.n_cpl_ring[1] < n1) wait_cycles(1);
        wait_cycles(300);
        if (sch.n_cmd_ring[0] != CFG.DIE_Q_DEPTH) begin
          tb_fail($sformatf(
                  "ring 0 dispatched %0d commands to a die with %0d credits",
                  sch.n_cmd_ring[0],
                  CFG.DIE_Q_DEPTH
                  ));
        end
        sch.hold_die = -1;
        wait_quiet();
      end
      "cqfull": begin
        int unsigned n0;
        int unsigned n1;
        vif.fetch_en <= 1'b1;
        fw.cq_pause[0] = 1;
        n0 = (CFG.NUM_TAGS > 64) ? 12 : 8;
        n1 = (CFG.NUM_TAGS > 64) ? 60 : 20;
        fork
          post_n(n0, 4'b0001, -1, 2);
          post_n(n1, 4'b0010, -1, 2);
        join
        while (fw.n_cpl_ring[1] + host.n_fetch_err < n1) wait_cycles(1);
        wait_cycles(500);
        if (vif.ring_stat[0].cq_tail != 16'(3)) begin
          tb_fail($sformatf("full CQ 0: tail %0d, expected 3", vif.ring_stat[0].cq_tail));
        end
        fw.cq_pause[0] = 0;
        wait_quiet();
      end
      "fetcherr": begin
        int unsigned nf;
        vif.fetch_en <= 1'b1;
        post_n(40, 4'hF);
        host.fetch_err_ring = 2;
        posting = 1;
        fork
          begin
            post_n(80, 4'hF);
            posting = 0;
          end
        join_none
        while (!vif.ring_stat[2].sq_stopped) wait_cycles(1);
        nf = host.n_fetch[2];
        wait_cycles(2000);
        if (host.n_fetch[2] != nf) tb_fail("stopped ring 2 fetched");
        if (!vif.ring_stat[2].sq_stopped) tb_fail("ring 2 restarted by itself");
        fw.restart_sq[2] = 1;
        while (posting) wait_cycles(1);
        wait_quiet();
      end
      "cqerr": begin
        vif.fetch_en <= 1'b1;
        host.cq_err_ring = 1;
        host.cq_err_idx = 2;
        posting = 1;
        fork
          begin
            post_n(120, 4'hF);
            posting = 0;
          end
        join_none
        while (!vif.ring_stat[1].cq_stopped) wait_cycles(1);
        wait_cycles(1000);
        if (!vif.ring_stat[1].cq_stopped) tb_fail("CQ 1 restarted by itself");
        if (host.n_cq_err != 1) tb_fail("completion write error not injected");
        fw.restart_cq[1] = 1;
        while (posting) wait_cycles(1);
        wait_quiet();
      end
      "reset": begin
        // Reset with fetches, commands and completion writes in flight; the block and
        // every model start again, then full traffic must run clean.
        fw.cq_lag = 3;
        vif.fetch_en <= 1'b1;
        post_n(60, 4'hF, -1, 1);
        wait_cycles(200 + $urandom_range(200));
        if (fw.rec.size() == 0) tb_fail("traffic ended before the reset");
        vif.rst_n <= 1'b0;
        wait_cycles(4);
        fw.restart_all();
        ev_cnt.delete();
        wait_cycles(2);
        vif.rst_n <= 1'b1;
        wait_cycles(3);
        post_n(300, 4'hF);
        wait_quiet();
      end
      "reg":   test_reg();
      "cb":    test_cb();
      "xor_abort": begin
        if (XCTX == 0) tb_fail("configuration without XOR contexts");
        fw.cq_lag = 3;
        fw.xor_pct = 60;
        fw.invalid_pct = 5;
        sch.x_cut_pct = 30;
        ab_waiters = 1;
        vif.fetch_en <= 1'b1;
        post_n(500, 4'hF);
        wait_quiet();
        $display("fe xor_abort: %0d accumulates, %0d parity programs, %0d read-outs, %0d reads",
                 sch.n_xacc, sch.n_xpar, sch.n_xro, sch.n_xrd);
        $display("fe xor_abort: %0d aborted in their slot, %0d completed unread, %0d unlocks",
                 sch.n_xab, sch.n_xcut, sch.n_xunlock);
        if (sch.n_xab < 3 || sch.n_xcut < 5 || sch.n_xunlock != sch.n_xab + sch.n_xcut) begin
          tb_fail("too few aborted waiters or unread completions, or an unlock missing");
        end
      end
      "cbfair": test_cbfair();
      "cbfair_rand": test_cbfair_rand();
      "cbfair_w": test_cbfair_w();
      "xor": begin
        if (XCTX == 0) tb_fail("configuration without XOR contexts");
        fw.cq_lag = 3;
        fw.xor_pct = 60;
        fw.invalid_pct = 15;
        vif.fetch_en <= 1'b1;
        post_n(700, 4'hF);
        wait_quiet();
        $display("fe xor: %0d accumulates registered, %0d parity programs, %0d read-outs",
                 sch.n_xacc, sch.n_xpar, sch.n_xro);
        $display("fe xor: %0d context reads, %0d ordering holds", sch.n_xrd, n_xhold_dut);
        if (sch.n_xacc < 50 || sch.n_xpar < 10 || sch.n_xro < 10 || n_xhold_dut < 10) begin
          tb_fail("too few XOR commands or ordering holds");
        end
      end
      default: tb_fail({"unknown test ", test});
    endcase
    final_checks();
    $display("fe %s: %0d descriptors, %0d commands, %0d completions (%0d invalid), %0d fetches",
             test, fw.n_posted, sch.n_cmd, fw.n_cpl, fw.n_inv,
             host.n_fetch[0] + host.n_fetch[1] + host.n_fetch[2] + host.n_fetch[3]);
    $display("IDN-TEST PASS %s", name);
    $finish;
  end

  `include "tb_fe_reg_test.svh"
  `include "tb_fe_cb_test.svh"
  `include "tb_fe_cbfair_test.svh"
  `include "tb_fe_cbfair_rand_test.svh"
  `include "tb_fe_cbfair_w_test.svh"
endmodule

// idn_test_xor_clear_race: a poison in the cycle of a clear (XOR test plan, Top level, Aborts
// and poisons). Per round on context NCTX-1 (ring 0): stripe A, accumulating reads (xop 1,
// the first with clear) of programmed pages, the last of them a one-sector read that ends in
// error after its final (only) sector reached the context: its host write answers SLVERR
// (AXI_ERR), or it is aborted at its first host write address (ABORTED; write responses come
// up to 200 host cycles after the data, so the abort lands before the write is answered).
// Right behind it (same batch and doorbell, or a doorbell `gap` core cycles later) stripe B,
// accumulating reads of other pages with clear, and a read-out. The failed accumulate poisons
// stripe A, never the context cleared after it was issued: stripe B's read-out completes OK,
// equal bit for bit to the XOR of B's host data, computed here. Rounds with a waiter put a
// read-out of stripe A between the failed read and stripe B: it waited for the failed
// accumulate, so it completes XOR_POISONED and moves no data. Gaps 0 (three times: the AXI
// latency is random), 20, 60, 150, 400 and 1,500 cycles, each with both causes, with and
// without the waiter (32 rounds). XOR_CTX idle after every round; the error interrupt with
// XOR_POISON expected (not checked per round: a poison dropped by a later clear need not
// raise it). +unc=1: the failed member is a read of sectors 0 and SPP-1 of a page whose
// sector SPP-1 is beyond correction, so it ends UNCORR before its final sector (sector 0's
// words already sent, the end a cancel at its completion) and stripe B's clear is posted at
// once (gaps 0 five times, 20, 60; 7 rounds, no waiter).
class idn_test_xor_clear_race extends idn_test_xor_base;
  localparam int unsigned RING_X = 0;
  localparam int unsigned BLK = 70;
  int unsigned ctx = NCTX - 1;
  int unsigned n;
  int unsigned dies[$];
  idn_cmd pa[$];  // programmed pages of stripe A (page 0) and B (page 1)
  idn_cmd pb[$];
  idn_cmd pf;  // +unc=1: the failed member's page, sector SPP-1 beyond correction
  bit unc;
  int unsigned n_round;
  int unsigned n_wait_poisoned;
  int unsigned n_abort_late;  // aborts that found the failed read's writes all answered
  idn_xor_aw_watch aww;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.lat_max = 200;  // write responses up to 200 host cycles after the data
    env.set_watchdog(6_000_000);
  endfunction

  // One round: gap core cycles between the failed read's doorbell and stripe B's. abort: the
  // failed read is aborted at its first host write address instead of answered SLVERR.
  task round(int unsigned gap, bit waiter, bit abort, bit fail_early = 1'b0);
    idn_cmd qa[$], qb[$], all[$], rb[$];
    idn_cmd bad, wa, ro;
    byte unsigned x[];
    logic [31:0] one;
    string what = $sformatf(
        "round %0d (gap %0d, %s, %s)",
        n_round,
        gap,
        waiter ? "waiter" : "no waiter",
        fail_early ? "uncorrectable before the final sector" : (abort ? "abort" : "SLVERR")
    );
    // Stripe A: the pages but the last as full reads, the first with clear.
    for (int k = 0; k < n - 2; k++)
      qa.push_back(mk_xr(pa[k].die, BLK, 0, ctx, IDN_XOP_ACC, k == 0));
    // The failed member: one sector of the last page, its host write answered SLVERR or the
    // read aborted when its write starts.
    one = '0;
    one[n_round%SPP] = 1;
    if (fail_early) begin
      // Sector 0 is delivered (its words go to the context), sector SPP-1 fails: the read
      // ends without its final sector's delivery.
      one = '0;
      one[0] = 1;
      one[SPP-1] = 1;
      bad = mk(IDN_OPC_READ, pf.die, 2'b01, BLK, 2, one, t);
    end else bad = mk(IDN_OPC_READ, pa[n-2].die, 2'b01, BLK, 0, one, t);
    bad.feat_addr = xctl(ctx, IDN_XOP_ACC, 0);
    env.fw.alloc(bad, bad.need_bytes());
    aww.watch(bad);
    if (fail_early) begin
    end else if (!abort)
      foreach (bad.seg[j])
        env.mem.add_err(bad.seg[j].addr, bad.seg[j].addr + 64 * bad.seg[j].len, IDN_AXI_SLVERR, 0,
                        1, -1);
    foreach (qa[i]) env.fw.submit(qa[i], RING_X, -1, 0);
    env.fw.submit(bad, RING_X, -1, 0);
    if (fail_early) begin
    end else if (abort) expect_aborted(bad);
    else begin
      env.refm.expect_axi_err(bad);
      env.refm.xor_cancel(bad, "AXI error on its host write after its final sector");
    end
    if (abort)
      fork
        begin
          longint w0 = env.evif.ccyc;
          while (aww.first_cyc < 0 && env.evif.ccyc - w0 < 400_000) @(negedge env.evif.clk_host);
          env.fw.abort(bad.tag);
          if (bad.done) n_abort_late++;
        end
      join_none
    if (waiter) begin
      wa = mk_ro(ctx);
      env.fw.submit(wa, RING_X, -1, 0);
      if (wa.exp_status != IDN_ST_XOR_POISONED)
        idn_env_log::err("xor", $sformatf("%s: the waiter not predicted XOR_POISONED", what));
    end
    if (gap != 0) begin
      env.fw.doorbell(RING_X);
      env.wait_core(gap);
    end
    // Stripe B with clear, then its read-out.
    for (int k = 0; k < n - 1; k++) begin
      idn_cmd c = mk_xr(pb[k].die, BLK, 1, ctx, IDN_XOP_ACC, k == 0);
      env.fw.submit(c, RING_X, -1, 0);
      qb.push_back(c);
    end
    ro = mk_ro(ctx);
    env.fw.submit(ro, RING_X, -1, 0);
    env.fw.doorbell(RING_X);
    all = qa;
    all.push_back(bad);
    if (waiter) all.push_back(wa);
    foreach (qb[k]) all.push_back(qb[k]);
    all.push_back(ro);
    foreach (all[i]) wait_done(all[i]);
    if (fail_early && (bad.exp_status != IDN_ST_UNCORR || bad.cpl[1] != IDN_ST_UNCORR))
      idn_env_log::err("xor", $sformatf("%s: %s not uncorrectable", what, bad.str()));
    env.fw.wait_idle();
    env.mem.errs.delete();
    if (waiter && wa.cpl[1] == IDN_ST_XOR_POISONED) n_wait_poisoned++;
    xor_of(pb, x);
    cmp_host(ro, x, $sformatf("%s: stripe B after the failed accumulate", what));
    n_ro_checked++;
    chk_ctx(ctx, what);
    n_round++;
  endtask

  task body();
    int unsigned gaps[$] = '{0, 0, 0, 20, 60, 150, 400, 1500};
    n = stripe_n();
    stripe_dies(n, 0, dies);
    fast_nand();
    env.sb.expect_err_irq = 1000;  // XOR_POISON after each failed accumulate
    xor_irq_on();
    for (int k = 0; k < n - 1; k++) begin
      pa.push_back(mk(IDN_OPC_PROGRAM, dies[k], PLANES_ALL, BLK, 0, '0, t));
      pb.push_back(mk(IDN_OPC_PROGRAM, dies[k], PLANES_ALL, BLK, 1, '0, t));
      env.fw.submit(pa[k], 1);
      env.fw.submit(pb[k], 1);
    end
    if (!$value$plusargs("unc=%d", unc)) unc = 1'b0;
    if (unc) begin
      pf = mk(IDN_OPC_PROGRAM, dies[n-2], PLANES_ALL, BLK, 2, '0, t);
      env.fw.submit(pf, 1);
    end
    env.fw.wait_idle();
    foreach (pa[k]) add_errors(pa[k], t / 2);
    aww = new();
    env.mem.lis.push_back(aww);
    if (unc) begin
      env.refm.inject_errors(pf.die, 0, BLK, 2, SPP - 1, 2 * t + 2, t);
      foreach (gaps[i]) if (i < 3 || gaps[i] <= 60) round(gaps[i], 1'b0, 1'b0, 1'b1);
      round(0, 1'b0, 1'b0, 1'b1);
      round(0, 1'b0, 1'b0, 1'b1);
    end else foreach (gaps[i]) for (int k = 0; k < 4; k++) round(gaps[i], k % 2, k / 2);
    $display("IDN-MEASURE xor_clear_race: %0d rounds, %0d waiters XOR_POISONED, %0d read-outs, %s",
             n_round, n_wait_poisoned, n_ro_checked, $sformatf("%0d aborts after the completion",
                                                               n_abort_late));
    report();
  endtask
endclass

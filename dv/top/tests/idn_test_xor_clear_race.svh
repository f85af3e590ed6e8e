// idn_test_xor_clear_race: a poison in the cycle of a clear (XOR test plan, Top level, Aborts
// and poisons). Per round on context NCTX-1 (ring 0): stripe A, accumulating reads (xop 1,
// the first with clear) of programmed pages, the last of them a one-sector read whose host
// write answers SLVERR, so that it ends AXI_ERR after its final (only) sector reached the
// context; right behind it (same batch and doorbell, or a doorbell `gap` core cycles later)
// stripe B, accumulating reads of other pages with clear, and a read-out. The accumulate that
// ended in error poisons stripe A, never the context cleared after it was issued: stripe B's
// read-out completes OK, equal bit for bit to the XOR of B's host data, computed here.
// Rounds with a waiter put a read-out of stripe A between the failed read and stripe B: it
// waited for the failed accumulate, so it completes XOR_POISONED and moves no data. The gaps
// sweep 0 (four times: the AXI latency is random) to 1,500 cycles, with and without the
// waiter. XOR_CTX idle after every round; the error interrupt with XOR_POISON expected (not
// checked per round: a poison dropped by a later clear need not raise it).
class idn_test_xor_clear_race extends idn_test_xor_base;
  localparam int unsigned RING_X = 0;
  localparam int unsigned BLK = 70;
  int unsigned ctx = NCTX - 1;
  int unsigned n;
  int unsigned dies[$];
  idn_cmd pa[$];  // programmed pages of stripe A (page 0) and B (page 1)
  idn_cmd pb[$];
  int unsigned n_round;
  int unsigned n_wait_poisoned;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(4_000_000);
  endfunction

  // One round: gap core cycles between the failed read's doorbell and stripe B's.
  task round(int unsigned gap, bit waiter);
    idn_cmd qa[$], qb[$], all[$], rb[$];
    idn_cmd bad, wa, ro;
    byte unsigned x[];
    logic [31:0] one;
    string what = $sformatf(
        "round %0d (gap %0d, %s)", n_round, gap, waiter ? "waiter" : "no waiter"
    );
    // Stripe A: the pages but the last as full reads, the first with clear.
    for (int k = 0; k < n - 2; k++)
      qa.push_back(mk_xr(pa[k].die, BLK, 0, ctx, IDN_XOP_ACC, k == 0));
    // The failed member: one sector of the last page, its host write answered SLVERR.
    one = '0;
    one[n_round%SPP] = 1;
    bad = mk(IDN_OPC_READ, pa[n-2].die, 2'b01, BLK, 0, one, t);
    bad.feat_addr = xctl(ctx, IDN_XOP_ACC, 0);
    env.fw.alloc(bad, bad.need_bytes());
    foreach (bad.seg[j])
      env.mem.add_err(bad.seg[j].addr, bad.seg[j].addr + 64 * bad.seg[j].len, IDN_AXI_SLVERR, 0, 1,
                      -1);
    foreach (qa[i]) env.fw.submit(qa[i], RING_X, -1, 0);
    env.fw.submit(bad, RING_X, -1, 0);
    env.refm.expect_axi_err(bad);
    env.refm.xor_cancel(bad, "AXI error on its host write after its final sector");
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
    int unsigned gaps[$] = '{0, 0, 0, 0, 10, 20, 40, 60, 100, 150, 250, 400, 800, 1500};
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
    env.fw.wait_idle();
    foreach (pa[k]) add_errors(pa[k], t / 2);
    foreach (gaps[i]) begin
      round(gaps[i], 0);
      round(gaps[i], 1);
    end
    $display("IDN-MEASURE xor_clear_race: %0d rounds, %0d waiters XOR_POISONED, %0d read-outs",
             n_round, n_wait_poisoned, n_ro_checked);
    report();
  endtask
endclass

// idn_test_xor_abort_rule: aborts of XOR commands in the phases where the rule of the XOR test
// plan (Top level, Aborts and poisons) applies: an abort removes a queued command in any
// phase, the aside slot and the scheduler's queue included; an aborted parity program or
// read-out completes ABORTED, releases every lock and count it holds and leaves its context
// as it was (neither cleared nor poisoned), also when data already moved; an accumulate that
// completes with any status but OK poisons its context when any of its words reached it.
// The helpers (stripes on context NCTX-1 on ring 0, blockers on ring 2, the 400-cycle AXI
// read latency) are those of idn_test_xor_abort. +part= selects one phase:
//   sched:    a parity program queued in its die's queue (its block waits on an erase with
//             a read of the block ahead, so it may not reserve) holds the context's lock;
//             accumulates of the next stripe without clear and a read-out of the context
//             are posted behind it and must not be registered (count zero, no AXI read of
//             their host data) while it is queued. Abort: ABORTED, its page erased; the
//             accumulates and the read-out complete, the read-out equal bit for bit to the
//             XOR of both stripes (the context neither cleared nor poisoned);
//   aside:    a parity program in its aside slot, waiting for an accumulate held queued:
//             ABORTED, its page erased; the read-out behind it exact;
//   ro_wait:  a read-out in its aside slot, waiting for an accumulate held queued: ABORTED,
//             nothing written to its buffer; a second read-out behind it exact;
//   ro_data:  a read-out whose first write to host memory was seen (AXI writes slowed to
//             25 % ready): ABORTED, no write to its buffer after its completion; a second
//             read-out exact;
//   acc_last: an accumulating program, the last member of its stripe, aborted as soon as
//             every read of its host data has been answered (the last R beat taken at the
//             AXI memory) and so before its die saw the program command (the sector of that
//             beat still in the encoder; datacenter: plain programs on the other dies keep
//             the encoder busy): ABORTED, the context poisoned; the parity program and the
//             read-out posted after it complete XOR_POISONED and move no data, XOR_CTX
//             poisoned with count zero, the error interrupt with XOR_POISON, the aborted
//             page and the parity page erased.
// Every phase ends with a clear and a fresh stripe checked bit for bit; the cycle watchdog
// and the progress limit catch a hang.
class idn_test_xor_abort_rule extends idn_test_xor_abort;
  idn_xor_aw_watch aww;

  function new(idn_env env);
    super.new(env);
    if (!$value$plusargs("part=%s", part)) part = "sched";
  endfunction

  virtual function void configure();
    super.configure();
    if (part == "ro_data") env.cfg.w_ready_pct = 25;
  endfunction

  // An aborted read-out: ABORTED; before its data (nowrite) its buffer keeps its fill.
  function void expect_aborted_ro(idn_cmd c, bit nowrite);
    expect_aborted(c);
    if (nowrite)
      foreach (c.exp_chk[j]) begin
        c.exp_buf[j] = c.fill;
        c.exp_chk[j] = 1;
      end
  endfunction

  // XOR of two stripes' host data, computed here.
  static function void xor_two(idn_cmd a[$], idn_cmd b[$], output byte unsigned x[]);
    idn_cmd q[$];
    q = a;
    foreach (b[k]) q.push_back(b[k]);
    xor_of(q, x);
  endfunction

  // The context as it was: XOR_CTX idle with count zero, no XOR_POISON interrupt.
  task chk_kept(string what);
    logic [31:0] v;
    chk_clean(what);
    ctx_raw(v);
    if (v[1:0] != 2'(idn_xor_model::ST_IDLE) || v[2] || v[24:16] != 0)
      idn_env_log::err("xor", $sformatf("%s: XOR_CTX[%0d] reads %08h, idle expected", what, ctx, v
                       ));
  endtask

  // Every read of the watched buffer (arw) requested and answered: c's bytes requested and no
  // read burst of the buffer left at the AXI memory (it drops a burst with its last R beat).
  function bit reads_answered(idn_cmd c);
    if (arw.n_bytes < c.need_bytes()) return 0;
    foreach (env.mem.rq[i]) begin
      longint lo = env.mem.rq[i].addr;
      longint hi = lo + env.mem.rq[i].len * WB;
      foreach (arw.lo[j]) if (lo < arw.hi[j] && hi > arw.lo[j]) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // A parity program aborted in the scheduler's queue
  // ---------------------------------------------------------------------------------------
  task sched_phase(int unsigned blk);
    idn_cmd a[$], b[$], q[$];
    idn_cmd pp, ro;
    int unsigned dp = dies[n-1];
    longint t_bers = env.refm.die[dp].t_bers;
    logic [31:0] cv;
    byte unsigned x[];
    string what = "parity program aborted in the scheduler's queue";
    idn_env_log::info("xor", $sformatf("phase: %s", what));
    env.fw.err_irq_seen = 0;
    // Stripe A accumulated and finished.
    post_members(blk, 2, a);
    env.fw.doorbell(RING_X);
    wait_all(a);
    // The parity die busy with an erase of the block, a read of the block queued behind it.
    block_die(dp, blk, 1);
    pp = mk_xp(dp, blk, 2, ctx, IDN_XOP_ONLY, 0);
    env.fw.submit(pp, RING_X, -1, 0);
    expect_aborted_prog(pp);
    // Stripe B's accumulates without clear, then a read-out: held by the lock.
    for (int k = 0; k < n - 1; k++) begin
      idn_cmd c = mk_xp(dies[k], blk, 3, ctx, IDN_XOP_ACC, 0);
      if (k == 0) begin
        env.fw.alloc(c, c.need_bytes());
        arw.watch(c);
      end
      env.fw.submit(c, RING_X, -1, 0);
      b.push_back(c);
    end
    ro = mk_ro(ctx);
    env.fw.submit(ro, RING_X, -1, 0);
    env.fw.doorbell(RING_X);
    env.wait_core(8000);
    ctx_raw(cv);
    if (pp.done || cv[24:16] != 0 || cv[2] || arw.n_ar != 0)
      idn_env_log::err("xor", $sformatf(
                       "%s: not holding the lock at the abort (done %0d, XOR_CTX %08h, %0d %s",
                       what,
                       pp.done,
                       cv,
                       arw.n_ar,
                       "reads of stripe B's host data)"
                       ));
    env.fw.abort(pp.tag);
    q = b;
    q.push_back(pp);
    q.push_back(ro);
    wait_all(q);
    env.fw.wait_idle();
    env.refm.die[dp].t_bers = t_bers;
    log_end(what, pp, pp, ro);
    xor_two(a, b, x);
    cmp_host(ro, x, $sformatf("%s: read-out of both stripes", what));
    n_ro_checked++;
    chk_kept(what);
    chk_erased(dp, blk, 2, $sformatf("%s: the aborted parity page", what));
    fresh_stripe(blk, 4, what);
    n_phase++;
  endtask

  // ---------------------------------------------------------------------------------------
  // A parity program or a read-out aborted in its aside slot
  // ---------------------------------------------------------------------------------------
  task aside_phase(bit is_ro, int unsigned blk);
    idn_cmd m[$], q[$];
    idn_cmd v, ro;
    int unsigned dp = dies[n-1];
    longint t_bers_h = env.refm.die[dies[1]].t_bers;
    logic [31:0] cv;
    string what = is_ro ? "read-out aborted in its aside slot" :
        "parity program aborted in its aside slot";
    idn_env_log::info("xor", $sformatf("phase: %s", what));
    env.fw.err_irq_seen = 0;
    block_die(dies[1], blk, 1);  // member 1's accumulate held queued
    post_members(blk, 2, m);
    if (is_ro) begin
      v = mk_ro(ctx);
      env.fw.submit(v, RING_X, -1, 0);
      expect_aborted_ro(v, 1);
    end else begin
      v = mk_xp(dp, blk, 2, ctx, IDN_XOP_ONLY, 0);
      env.fw.submit(v, RING_X, -1, 0);
      expect_aborted_prog(v);
    end
    ro = mk_ro(ctx);
    env.fw.submit(ro, RING_X, -1, 0);
    env.fw.doorbell(RING_X);
    env.wait_core(6000);
    ctx_raw(cv);
    if (v.done || cv[24:16] == 0 || cv[1:0] != 2'(idn_xor_model::ST_ACC))
      idn_env_log::err("xor", $sformatf(
                       "%s: not waiting at the abort (done %0d, XOR_CTX %08h)", what, v.done, cv));
    env.fw.abort(v.tag);
    q = m;
    q.push_back(v);
    q.push_back(ro);
    wait_all(q);
    env.fw.wait_idle();
    env.refm.die[dies[1]].t_bers = t_bers_h;
    log_end(what, v, v, ro);
    chk_ro(ro, m, $sformatf("%s: the read-out behind it", what));
    chk_kept(what);
    if (!is_ro) chk_erased(dp, blk, 2, $sformatf("%s: the aborted parity page", what));
    fresh_stripe(blk, 4, what);
    n_phase++;
  endtask

  // ---------------------------------------------------------------------------------------
  // A read-out aborted during its data
  // ---------------------------------------------------------------------------------------
  task ro_data_phase(int unsigned blk);
    idn_cmd m[$], q[$];
    idn_cmd v, ro;
    longint w0;
    logic [31:0] cv;
    bit busy_seen = 0;
    string what = "read-out aborted during its data";
    idn_env_log::info("xor", $sformatf("phase: %s", what));
    env.fw.err_irq_seen = 0;
    post_members(blk, 2, m);
    env.fw.doorbell(RING_X);
    wait_all(m);
    v = mk_ro(ctx);
    env.fw.alloc(v, v.need_bytes());
    aww.watch(v);
    env.fw.submit(v, RING_X, -1, 0);
    expect_aborted_ro(v, 0);
    ro = mk_ro(ctx);
    env.fw.submit(ro, RING_X, -1, 0);
    env.fw.doorbell(RING_X);
    w0 = env.evif.ccyc;
    while (aww.first_cyc < 0 && !v.done && env.evif.ccyc - w0 < POLL_MAX) begin
      ctx_raw(cv);
      if (cv[2]) busy_seen = 1;
    end
    env.fw.abort(v.tag);
    ctx_raw(cv);
    if (cv[2]) busy_seen = 1;
    if (aww.first_cyc < 0 || v.done || !busy_seen)
      idn_env_log::err("xor", $sformatf(
                       "%s: not in its data at the abort (%0d writes, done %0d, busy seen %0d)",
                       what,
                       aww.n_aw,
                       v.done,
                       busy_seen
                       ));
    q.push_back(v);
    q.push_back(ro);
    wait_all(q);
    env.fw.wait_idle();
    idn_env_log::info("xor", $sformatf(
                      "%s: %0d writes (%0d bytes) to its buffer", what, aww.n_aw, aww.n_bytes));
    log_end(what, v, v, ro);
    chk_ro(ro, m, $sformatf("%s: the read-out behind it", what));
    chk_kept(what);
    fresh_stripe(blk, 4, what);
    n_phase++;
  endtask

  // ---------------------------------------------------------------------------------------
  // An accumulating program aborted after its last word reached the context
  // ---------------------------------------------------------------------------------------
  task acc_last_phase(int unsigned blk);
    idn_cmd m[$], q[$], load[$];
    idn_cmd v, pp, ro;
    int unsigned dv = dies[n-2];
    idn_unit_probe::ejob_t ej[$];
    longint t0, w0, t_ab;
    string what = "accumulating program aborted after its last word";
    idn_env_log::info("xor", $sformatf("phase: %s", what));
    env.fw.err_irq_seen = 0;
    // Members 0 .. n-3 accumulated and finished (the first with clear).
    for (int k = 0; k < n - 2; k++) begin
      idn_cmd c = mk_xp(dies[k], blk, 2, ctx, IDN_XOP_ACC, k == 0);
      env.fw.submit(c, RING_X, -1, 0);
      m.push_back(c);
    end
    env.fw.doorbell(RING_X);
    wait_all(m);
    // Datacenter: plain programs on dies outside the stripe fill the encoder first.
    if (NUM_CH >= 8)
      for (int d = 0; d < NUM_DIES && load.size() < 8; d++) begin
        bit in_stripe = 0;
        foreach (dies[k]) if (dies[k] == d) in_stripe = 1;
        if (in_stripe) continue;
        load.push_back(mk(IDN_OPC_PROGRAM, d, PLANES_ALL, blk, 2, '0, t));
        env.fw.submit(load[$], RING_B, -1, 0);
      end
    t0 = env.evif.ccyc;
    v  = mk_xp(dv, blk, 2, ctx, IDN_XOP_ACC, 0);
    env.fw.alloc(v, v.need_bytes());
    arw.watch(v);
    env.fw.submit(v, RING_X, -1, 0);
    expect_aborted_prog(v);
    if (NUM_CH >= 8) env.fw.doorbell(RING_B);
    env.fw.doorbell(RING_X);
    // Aimed by what the bench sees: every read of its host data requested and answered (no
    // burst of its buffer left at the AXI memory, which drops a burst with its last R beat).
    // The sector of that beat is still in the codec then: its encode job starts after its
    // last word is written and reads the slot at LANE_W bits per cycle (128 core cycles per
    // sector in datacenter, 256 in boot), and the program's PROG_READY waits for that encode
    // (an abort after PROG_READY runs on: OK); in datacenter the plain programs on the other
    // dies keep the lanes and the encode job register busy as well.
    w0 = env.evif.ccyc;
    forever begin
      if (reads_answered(v) || v.done || env.evif.ccyc - w0 >= POLL_MAX) break;
      @(negedge env.evif.clk_host);
    end
    t_ab = env.evif.ccyc;
    idn_unit_probe::ejobs(v.tag, t0, ej);
    if (v.done || !reads_answered(v) || op_at(dv, OP_PROG1, t0) >= 0)
      idn_env_log::err("xor", $sformatf(
                       "%s: not between its data and its program (done %0d, %0d of %0d bytes)",
                       what,
                       v.done,
                       arw.n_bytes,
                       v.need_bytes()
                       ));
    env.fw.abort(v.tag);
    idn_env_log::info("xor", $sformatf(
                      "%s: last read answered at %0d, abort written at %0d, %0d of %0d %s",
                      what,
                      t_ab,
                      env.evif.ccyc,
                      ej.size(),
                      v.nsect(),
                      "encode jobs taken before it"
                      ));
    wait_done(v);
    // The waiters posted after the aborted accumulate's completion: the context is poisoned.
    pp = mk_xp(dies[n-1], blk, 2, ctx, IDN_XOP_ONLY, 0);
    ro = mk_ro(ctx);
    env.fw.submit(pp, RING_X, -1, 0);
    env.fw.submit(ro, RING_X, -1, 0);
    if (pp.exp_status != IDN_ST_XOR_POISONED || ro.exp_status != IDN_ST_XOR_POISONED)
      idn_env_log::err("xor", $sformatf("%s: waiters not predicted XOR_POISONED", what));
    env.fw.doorbell(RING_X);
    q = load;
    q.push_back(pp);
    q.push_back(ro);
    wait_all(q);
    env.fw.wait_idle();
    log_end(what, v, pp, ro);
    chk_poisoned(what);
    chk_erased(dv, blk, 2, $sformatf("%s: the aborted page", what));
    chk_erased(dies[n-1], blk, 2, $sformatf("%s: the parity page", what));
    fresh_stripe(blk, 4, what);
    n_phase++;
  endtask

  task body();
    n = stripe_n();
    stripe_dies(n, 1, dies);
    arw = new();
    aww = new();
    env.mem.lis.push_back(arw);
    env.mem.lis.push_back(aww);
    fast_nand();
    env.sb.expect_err_irq = 1000;  // XOR_POISON after a poison
    xor_irq_on();
    env.fw.err_irq_seen = 0;
    case (part)
      "aside": aside_phase(0, 40);
      "ro_wait": aside_phase(1, 41);
      "ro_data": ro_data_phase(42);
      "acc_last": acc_last_phase(43);
      default: sched_phase(44);
    endcase
    $display("IDN-MEASURE xor_abort_rule: %s, %0d phases, %0d read-outs compared", part, n_phase,
             n_ro_checked);
    report();
  endtask
endclass

// idn_test_xor_abort: abort by tag of XOR programs at each phase (XOR engine chapter,
// Integration: Operations, Ordering, Errors, Deadlock argument; recovery engine chapter,
// Abort and XOR; scheduler chapter, Abort; DMA chapter, Errors and abort). One stripe per
// phase on context NCTX-1: accumulating programs (xop 1, the first with clear), a parity
// program (xop 2) and a read-out of the context, on ring 0; blockers on ring 2.
// +part=acc: the abort of member 1, an accumulating program:
//   queued: held QUEUED (its block waits on an erase, and a read of the block without slots
//           is ahead of it, so it may not reserve), aborted with the parity program and the
//           read-out waiting for its accumulate: ABORTED, no AXI read of its buffer; its
//           accumulate is cancelled, so the waiters complete XOR_POISONED;
//   fetch:  aborted at the first read request of its host data (400-cycle AXI latency):
//           ABORTED, context poisoned, waiters XOR_POISONED;
//   ready:  aborted after its data is in, while its die erases the block: it holds its
//           slots and runs on, OK; the stripe's parity and read-out are exact;
//   prog:   aborted during its array program (after the confirm): OK, stripe exact.
//   Poisoned phases: XOR_CTX reads poisoned with count zero, IRQ_STATUS.XOR_POISON comes,
//   the aborted page and the parity page stay erased.
// +part=par: the abort of the parity program:
//   wait:   while it waits in its context's aside slot for an accumulate held queued: an
//           abort removes a queued command in any phase, the aside slot included (XOR
//           engine chapter, Integration: Errors, aborts and poison): ABORTED, page erased,
//           the context unchanged (the read-out after it is exact);
//   fill:   while XOR_CTX.busy shows its context read: ABORTED, page erased, the context
//           unchanged (a read-out and a second parity program from it are exact);
//   ready:  after its fill, while its die erases the block: runs on, OK, exact;
//   prog:   during its array program: OK, exact.
// After every phase a clear and a fresh stripe are checked bit for bit; the cycle watchdog
// catches a hang.
class idn_test_xor_abort extends idn_test_xor_base;
  localparam int unsigned RING_X = 0;  // stripes: one ring for the context
  localparam int unsigned RING_B = 2;  // blockers
  localparam logic [7:0] OP_PROG1 = 8'h80;
  localparam logic [7:0] OP_PROG2 = 8'h10;
  localparam longint T_LONG_BERS = 60_000;
  localparam longint T_LONG_PROG = 30_000;
  localparam longint POLL_MAX = 400_000;  // core cycles a phase point is waited for
  string part;
  int unsigned ctx = NCTX - 1;
  int unsigned n;
  int unsigned dies[$];
  idn_xor_ar_watch arw;
  int unsigned n_phase;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;  // every AXI read waits 400 host cycles: a fetch spans them
    env.cfg.fixed_lat_cyc = 400;
    env.set_watchdog(6_000_000);
  endfunction

  // First command cycle op on die d after core cycle from (-1: none).
  function longint op_at(int unsigned d, logic [7:0] op, longint from);
    idn_nand_pkg::idn_nand_die x = env.refm.die[d];
    foreach (x.cmd_log[j])
    if (x.cmd_log[j].cyc > from && x.cmd_log[j].op == op) return x.cmd_log[j].cyc;
    return -1;
  endfunction

  task wait_op(int unsigned d, logic [7:0] op, longint from, string what);
    longint t0 = env.evif.ccyc;
    while (op_at(
        d, op, from
    ) < 0) begin
      env.wait_core(20);
      if (env.evif.ccyc - t0 > POLL_MAX) begin
        idn_env_log::err("xor", $sformatf("%s: command %02h on die %0d not seen", what, op, d));
        return;
      end
    end
  endtask

  // An aborted program expected ABORTED: cut, no NAND operation, so its page stays erased
  // (the model's prediction of the page is undone). An accumulate's abort poisons its context.
  function void expect_aborted_prog(idn_cmd c);
    expect_aborted(c);
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      if (!c.sect_mask[b]) continue;
      r = env.refm.pg(c.die, b / IDN_SPP_MAX, c.block, c.page);
      r.st[b%IDN_SPP_MAX] = idn_ref_page::PG_ERASED;
    end
  endfunction

  // A plain read of a page expected erased (from the model: never programmed).
  task chk_erased(int unsigned d, int unsigned blk, int unsigned pg, string what);
    idn_cmd c = mk(IDN_OPC_READ, d, PLANES_ALL, blk, pg, '0, t);
    do_cmd(c, RING_X);
    if (c.exp_erased != c.sect_mask)
      idn_env_log::err("xor", $sformatf("%s: %s not predicted erased", what, c.str()));
  endtask

  // Erase of block blk on die d with a long tBERS (restored by the caller), then optionally a
  // plain read of page 1 of the block, queued behind the erase without slots.
  task block_die(int unsigned d, int unsigned blk, bit with_read);
    env.refm.die[d].t_bers = T_LONG_BERS;
    env.fw.submit(mk(IDN_OPC_ERASE, d, PLANES_ALL, blk, 0), RING_B, -1, 0);
    if (with_read) env.fw.submit(mk(IDN_OPC_READ, d, PLANES_ALL, blk, 1, '0, t), RING_B, -1, 0);
    env.fw.doorbell(RING_B);
    env.wait_core(2000);
  endtask

  // XOR_CTX of the context, its busy bit and count.
  task ctx_raw(output logic [31:0] v);
    rd_ctx(ctx, v);
  endtask

  // Members 0 .. n-2 as accumulating programs (the first with clear) at page pg of blk; the
  // watched member wm's buffer is allocated first and watched. pre_abort: that member is
  // expected ABORTED (the prediction, from the specification, precedes the later commands').
  task post_members(int unsigned blk, int unsigned pg, output idn_cmd m[$], input int wm = -1,
                    input bit pre_abort = 0);
    m.delete();
    for (int k = 0; k < n - 1; k++) begin
      idn_cmd c = mk_xp(dies[k], blk, pg, ctx, IDN_XOP_ACC, k == 0);
      if (k == wm) begin
        env.fw.alloc(c, c.need_bytes());
        arw.watch(c);
      end
      env.fw.submit(c, RING_X, -1, 0);
      if (k == wm && pre_abort) expect_aborted_prog(c);
      m.push_back(c);
    end
  endtask

  // The completions of a phase (checked against their expected status by the scoreboard).
  function void log_end(string what, idn_cmd v, idn_cmd pp, idn_cmd ro);
    idn_status_e sv = idn_status_e'(v.cpl[1]);
    idn_status_e sp = idn_status_e'(pp.cpl[1]);
    idn_status_e sr = idn_status_e'(ro.cpl[1]);
    idn_env_log::info("xor", $sformatf(
                      "%s: aborted tag %0d completed %s; parity program %s, read-out %s",
                      what,
                      v.tag,
                      sv.name(),
                      sp.name(),
                      sr.name()
                      ));
  endfunction

  task wait_all(idn_cmd q[$]);
    foreach (q[i]) wait_done(q[i]);
  endtask

  // A read-out equal bit for bit to the XOR of the members' host data.
  task chk_ro(idn_cmd ro, idn_cmd m[$], string what);
    byte unsigned x[];
    xor_of(m, x);
    cmp_host(ro, x, what);
    n_ro_checked++;
  endtask

  // The phase's poison: model, XOR_CTX (poisoned, count zero), the error interrupt.
  task chk_poisoned(string what);
    logic [31:0] v;
    if (!env.refm.xm.poisoned[ctx])
      idn_env_log::err("xor", $sformatf("%s: the model did not poison context %0d", what, ctx));
    wait_poison_irq(what);
    ctx_raw(v);
    if (v[1:0] != 2'(idn_xor_model::ST_POISONED) || v[24:16] != 0 || v[2])
      idn_env_log::err("xor", $sformatf(
                       "%s: XOR_CTX[%0d] reads %08h, poisoned idle expected", what, ctx, v));
    chk_ctx(ctx, what);
  endtask

  // No poison in a run-on phase: context idle, no XOR_POISON interrupt.
  task chk_clean(string what);
    env.wait_core(2000);
    if (env.fw.err_irq_seen[idn_reg_model::IRQ_XOR_POISON])
      idn_env_log::err("xor", $sformatf("%s: XOR_POISON error interrupt without a poison", what));
    chk_ctx(ctx, what);
  endtask

  // A clear and a fresh stripe at page pg: members, parity program, read-out, bit for bit.
  task fresh_stripe(int unsigned blk, int unsigned pg, string what);
    idn_cmd m[$];
    idn_cmd pp, ro, q[$];
    post_members(blk, pg, m);
    pp = mk_xp(dies[n-1], blk, pg, ctx, IDN_XOP_ONLY, 0);
    ro = mk_ro(ctx);
    env.fw.submit(pp, RING_X, -1, 0);
    env.fw.submit(ro, RING_X, -1, 0);
    env.fw.doorbell(RING_X);
    q = m;
    q.push_back(pp);
    q.push_back(ro);
    wait_all(q);
    env.fw.wait_idle();
    chk_ro(ro, m, $sformatf("%s: fresh stripe after the abort", what));
    chk_ctx(ctx, what);
  endtask

  // ---------------------------------------------------------------------------------------
  // Accumulating program aborted (member 1)
  // ---------------------------------------------------------------------------------------
  task acc_phase(string ph, int unsigned blk);
    idn_cmd m[$];
    idn_cmd pp, ro, v, q[$];
    int unsigned dv = dies[1];
    bit poisoned = (ph == "queued" || ph == "fetch");
    longint t0;
    longint t_bers = env.refm.die[dv].t_bers;
    longint t_prog = env.refm.die[dv].t_prog;
    logic [31:0] cv;
    string what = $sformatf("accumulating program aborted %s", ph);
    idn_env_log::info("xor", $sformatf("phase: %s", what));
    env.fw.err_irq_seen = 0;
    if (ph == "queued") block_die(dv, blk, 1);
    if (ph == "ready") block_die(dv, blk, 0);
    if (ph == "prog") env.refm.die[dv].t_prog = T_LONG_PROG;
    t0 = env.evif.ccyc;
    post_members(blk, 2, m, 1, poisoned);
    v  = m[1];
    pp = mk_xp(dies[n-1], blk, 2, ctx, IDN_XOP_ONLY, 0);
    ro = mk_ro(ctx);
    env.fw.submit(pp, RING_X, -1, 0);
    env.fw.submit(ro, RING_X, -1, 0);
    if (poisoned && (pp.exp_status != IDN_ST_XOR_POISONED || ro.exp_status != IDN_ST_XOR_POISONED))
      idn_env_log::err("xor", $sformatf("%s: waiters not predicted XOR_POISONED", what));
    env.fw.doorbell(RING_X);
    case (ph)
      "queued": begin
        env.wait_core(6000);
        ctx_raw(cv);
        if (v.done || arw.n_ar != 0 || cv[24:16] == 0)
          idn_env_log::err("xor", $sformatf(
                           "%s: not queued at the abort (done %0d, %0d reads, XOR_CTX %08h)",
                           what,
                           v.done,
                           arw.n_ar,
                           cv
                           ));
        env.fw.abort(v.tag);
      end
      "fetch": begin
        longint w0 = env.evif.ccyc;
        while (arw.first_cyc < 0 && env.evif.ccyc - w0 < POLL_MAX) @(negedge env.evif.clk_host);
        if (arw.first_cyc < 0) idn_env_log::err("xor", $sformatf("%s: no fetch seen", what));
        env.fw.abort(v.tag);
        idn_env_log::info(
            "xor", $sformatf(
            "%s: %0d reads (%0d bytes) requested at the abort", what, arw.n_ar, arw.n_bytes));
      end
      "ready": begin
        longint w0 = env.evif.ccyc;
        while (arw.n_bytes < v.need_bytes() && env.evif.ccyc - w0 < POLL_MAX) env.wait_core(20);
        env.wait_core(10_000);  // read data in, sectors encoded (PROG_READY)
        if (v.done || op_at(dv, OP_PROG1, t0) >= 0 || arw.n_bytes < v.need_bytes())
          idn_env_log::err("xor", $sformatf(
                           "%s: not waiting for its die at the abort (done %0d, %0d of %0d bytes)",
                           what,
                           v.done,
                           arw.n_bytes,
                           v.need_bytes()
                           ));
        env.fw.abort(v.tag);
      end
      default: begin
        wait_op(dv, OP_PROG2, t0, what);
        if (v.done) idn_env_log::err("xor", $sformatf("%s: done before the abort", what));
        env.fw.abort(v.tag);
      end
    endcase
    q = m;
    q.push_back(pp);
    q.push_back(ro);
    wait_all(q);
    env.fw.wait_idle();
    log_end(what, v, pp, ro);
    env.refm.die[dv].t_bers = t_bers;
    env.refm.die[dv].t_prog = t_prog;
    if (poisoned) begin
      if (ph == "queued" && arw.n_ar != 0)
        idn_env_log::err("xor", $sformatf("%s: %0d reads of its host data", what, arw.n_ar));
      chk_poisoned(what);
      chk_erased(dv, blk, 2, $sformatf("%s: the aborted page", what));
      chk_erased(dies[n-1], blk, 2, $sformatf("%s: the parity page", what));
    end else begin
      chk_ro(ro, m, what);
      chk_clean(what);
    end
    fresh_stripe(blk, 4, what);
    n_phase++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Parity program aborted
  // ---------------------------------------------------------------------------------------
  task par_phase(string ph, int unsigned blk);
    idn_cmd m[$];
    idn_cmd pp, ro, q[$];
    int unsigned dp = dies[n-1];
    longint t0;
    longint t_bers_h = env.refm.die[dies[1]].t_bers;
    longint t_bers = env.refm.die[dp].t_bers;
    longint t_prog = env.refm.die[dp].t_prog;
    logic [31:0] cv;
    string what = $sformatf("parity program aborted %s", ph);
    idn_env_log::info("xor", $sformatf("phase: %s", what));
    env.fw.err_irq_seen = 0;
    if (ph == "wait") block_die(dies[1], blk, 1);  // member 1's accumulate held queued
    if (ph == "ready") block_die(dp, blk, 0);
    if (ph == "prog") env.refm.die[dp].t_prog = T_LONG_PROG;
    post_members(blk, 2, m);
    if (ph == "wait") env.fw.doorbell(RING_X);
    else begin
      // Members done first: the only sweep of the context after them is the fill's read.
      env.fw.doorbell(RING_X);
      wait_all(m);
    end
    t0 = env.evif.ccyc;
    pp = mk_xp(dp, blk, 2, ctx, IDN_XOP_ONLY, 0);
    env.fw.submit(pp, RING_X, -1, 0);
    if (ph == "fill" || ph == "wait") expect_aborted_prog(pp);
    ro = mk_ro(ctx);
    env.fw.submit(ro, RING_X, -1, 0);
    env.fw.doorbell(RING_X);
    case (ph)
      "wait": begin
        env.wait_core(6000);
        ctx_raw(cv);
        if (pp.done || cv[24:16] == 0 || cv[1:0] != 2'(idn_xor_model::ST_ACC))
          idn_env_log::err(
              "xor", $sformatf(
              "%s: not waiting at the abort (done %0d, XOR_CTX %08h)", what, pp.done, cv));
        env.fw.abort(pp.tag);
      end
      "fill": begin
        longint w0 = env.evif.ccyc;
        do ctx_raw(cv); while (!cv[2] && !pp.done && env.evif.ccyc - w0 < POLL_MAX);
        env.fw.abort(pp.tag);
        ctx_raw(cv);
        if (!cv[2] || pp.done)
          idn_env_log::err("xor", $sformatf(
                           "%s: context read not running after the abort (XOR_CTX %08h, done %0d)",
                           what,
                           cv,
                           pp.done
                           ));
      end
      "ready": begin
        longint w0 = env.evif.ccyc;
        do ctx_raw(cv); while (!cv[2] && env.evif.ccyc - w0 < POLL_MAX);
        do ctx_raw(cv); while (cv[2] && env.evif.ccyc - w0 < POLL_MAX);
        env.wait_core(10_000);  // sectors encoded (PROG_READY)
        if (pp.done || op_at(dp, OP_PROG1, t0) >= 0)
          idn_env_log::err("xor", $sformatf("%s: not waiting for its die at the abort", what));
        env.fw.abort(pp.tag);
      end
      default: begin
        wait_op(dp, OP_PROG2, t0, what);
        if (pp.done) idn_env_log::err("xor", $sformatf("%s: done before the abort", what));
        env.fw.abort(pp.tag);
      end
    endcase
    q = m;
    q.push_back(pp);
    q.push_back(ro);
    wait_all(q);
    env.fw.wait_idle();
    log_end(what, pp, pp, ro);
    env.refm.die[dies[1]].t_bers = t_bers_h;
    env.refm.die[dp].t_bers = t_bers;
    env.refm.die[dp].t_prog = t_prog;
    chk_ro(ro, m, what);
    chk_clean(what);
    if (ph == "fill" || ph == "wait") begin
      idn_cmd p2 = mk_xp(dp, blk, 3, ctx, IDN_XOP_ONLY, 0);
      do_cmd(p2, RING_X);
      chk_erased(dp, blk, 2, $sformatf("%s: the aborted parity page", what));
      chk_ctx(ctx, what);
    end
    fresh_stripe(blk, 4, what);
    n_phase++;
  endtask

  task body();
    if (!$value$plusargs("part=%s", part)) part = "acc";
    n = stripe_n();
    stripe_dies(n, 1, dies);
    arw = new();
    env.mem.lis.push_back(arw);
    fast_nand();
    env.sb.expect_err_irq = 1000;  // XOR_POISON after each poison
    xor_irq_on();
    env.fw.err_irq_seen = 0;
    if (part == "par") begin
      par_phase("wait", 30);
      par_phase("fill", 31);
      par_phase("ready", 32);
      par_phase("prog", 33);
    end else begin
      acc_phase("queued", 20);
      acc_phase("fetch", 21);
      acc_phase("ready", 22);
      acc_phase("prog", 23);
    end
    $display("IDN-MEASURE xor_abort: %s, %0d phases, %0d read-outs compared", part, n_phase,
             n_ro_checked);
    report();
  endtask
endclass

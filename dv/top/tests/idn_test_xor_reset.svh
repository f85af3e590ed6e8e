// idn_test_xor_reset: reset under XOR traffic (XOR engine chapter, Poison: reset marks every
// context poisoned with count zero; the environment's reset-under-traffic mechanism of
// top_reset_traffic). Two rounds; in each, stripes run on every context: accumulating reads
// (xop 1 and 2, the first with clear) and a read-out, and, unless +no_xprog=1, accumulating
// programs and a parity program; plain reads and programs beside them. Round 0 resets both
// clock domains at a random moment (fixed seed); round 1 (AXI writes at 10 % ready) resets
// while a read-out sweep runs (XOR_CTX busy on an idle context with count zero, and still busy
// right before the reset). After each reset the
// firmware forgets what was in flight (pages cut by the reset are not checked again),
// reprograms the block, resets every die, and then:
// XOR_CTX of every context reads poisoned, not busy, count zero; a read-out of each context
// completes XOR_POISONED and writes nothing; a stripe with clear on each context is read out
// equal bit for bit to the XOR of its programmed data (computed here), and with the program
// group a parity page from accumulating programs is exact on the die and read back.
class idn_test_xor_reset extends idn_test_xor_base;
  localparam int unsigned BLK = 90;
  int unsigned n;
  int unsigned n_round;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(80);
    env.set_watchdog(6_000_000);
  endfunction

  // Traffic of one round at block blk: per context a read stripe of programmed pages and,
  // with the program group, a program stripe; plain commands beside them.
  task traffic(int unsigned blk, output idn_cmd ros[$]);
    idn_cmd pr[$];
    int unsigned dies[$];
    ros.delete();
    stripe_dies(n, 0, dies);
    for (int k = 0; k < n; k++) begin
      pr.push_back(mk(IDN_OPC_PROGRAM, dies[k], PLANES_ALL, blk, 0, '0, t));
      env.fw.submit(pr[k], 3);
    end
    env.fw.wait_idle();
    for (int c = 0; c < NCTX; c++) begin
      idn_cmd q[$];
      for (int k = 0; k < n - 1; k++)
      q.push_back(mk_xr(pr[k].die, blk, 0, c, (k % 2 == 0) ? IDN_XOP_ACC : IDN_XOP_ONLY, k == 0));
      ros.push_back(mk_ro(c));
      q.push_back(ros[$]);
      if (!no_xprog) begin
        for (int k = 0; k < n - 1; k++)
        q.push_back(mk_xp(dies[k], blk, 1 + c, c, IDN_XOP_ACC, k == 0));
        q.push_back(mk_xp(dies[n-1], blk, 1 + c, c, IDN_XOP_ONLY, 0));
        q.push_back(mk_ro(c));
      end
      submit_batch(q, c % 3);
    end
    for (int k = 0; k < n; k++)
      env.fw.submit(mk(IDN_OPC_READ, dies[k], PLANES_ALL, blk, 0, '0, t), 3);
  endtask

  // Reset with commands in flight: the firmware stops, both resets assert, what was in
  // flight is forgotten, the block is reprogrammed and every die reset.
  task cut(string what, bit in_sweep = 0);
    env.fw.stop_reaper = 1;
    env.wait_core(400);
    // During a sweep: a context still reads busy right before the reset.
    if (in_sweep) begin
      bit busy = 0;
      for (int c = 0; c < NCTX; c++) begin
        logic [31:0] v;
        rd_ctx(c, v);
        if (v[2]) busy = 1;
      end
      if (!busy) idn_env_log::err("xor", $sformatf("%s: no sweep running at the reset", what));
    end
    env.sb.allow_stray = 1;
    env.reset();
    foreach (env.fw.by_tag[tg]) begin
      idn_cmd o = env.fw.by_tag[tg];
      if (o.is_pg()) env.refm.expect_axi_err(o);  // page content unknown
      env.sb.drop_cmd(o);
    end
    idn_env_log::info("xor", $sformatf(
                      "%s: reset with %0d commands in flight", what, env.fw.n_outstanding));
    env.refm.xm.reset();
    env.init();
    fast_nand();
    env.sb.allow_stray = 0;
    env.fw.stop_reaper = 0;
    xor_irq_on();
    for (int d = 0; d < NUM_DIES; d++) env.fw.submit(mk(IDN_OPC_RESET, d, 2'b00, 0, 0), d % 4);
    env.fw.wait_idle();
  endtask

  // After the reset: every context poisoned and idle, its read-out XOR_POISONED, then a
  // clean stripe with clear per context, exact.
  task after(int unsigned blk, string what);
    int unsigned dies[$];
    for (int c = 0; c < IDN_XCTX_MAX; c++) begin
      logic [31:0] v;
      if (c >= NCTX) continue;
      rd_ctx(c, v);
      if (v != 32'(idn_xor_model::ST_POISONED))
        idn_env_log::err(
            "xor", $sformatf(
            "%s: XOR_CTX[%0d] reads %08h after reset, poisoned idle expected", what, c, v));
    end
    chk_ctx_all($sformatf("%s: after reset", what));
    for (int c = 0; c < NCTX; c++) begin
      idn_cmd ro = mk_ro(c);
      do_cmd(ro, 0);
      if (ro.exp_status != IDN_ST_XOR_POISONED)
        idn_env_log::err("xor", $sformatf("%s: %s not predicted XOR_POISONED", what, ro.str()));
    end
    stripe_dies(n, 1, dies);
    for (int c = 0; c < NCTX; c++) begin
      idn_cmd pr[$], q[$], xp[$];
      idn_cmd ro, par;
      byte unsigned x[];
      for (int k = 0; k < n - 1; k++) begin
        pr.push_back(mk(IDN_OPC_PROGRAM, dies[k], PLANES_ALL, blk, c, '0, t));
        env.fw.submit(pr[k], 3);
      end
      env.fw.wait_idle();
      for (int k = 0; k < n - 1; k++) q.push_back(mk_xr(dies[k], blk, c, c, IDN_XOP_ACC, k == 0));
      ro = mk_ro(c);
      q.push_back(ro);
      submit_batch(q, c % 3);
      env.fw.wait_idle();
      xor_of(pr, x);
      cmp_host(ro, x, $sformatf("%s: read stripe on context %0d", what, c));
      n_ro_checked++;
      if (no_xprog) continue;
      q.delete();
      for (int k = 0; k < n - 1; k++) begin
        xp.push_back(mk_xp(dies[k], blk, 4 + c, c, IDN_XOP_ACC, k == 0));
        q.push_back(xp[k]);
      end
      par = mk_xp(dies[n-1], blk, 4 + c, c, IDN_XOP_ONLY, 0);
      q.push_back(par);
      ro = mk_ro(c);
      q.push_back(ro);
      submit_batch(q, c % 3);
      env.fw.wait_idle();
      xor_of(xp, x);
      if (!same(x, par.wdata))
        idn_env_log::err(
            "xor", $sformatf(
            "%s: model: the parity page of context %0d is not the XOR of its stripe", what, c));
      cmp_host(ro, x, $sformatf("%s: program stripe on context %0d", what, c));
      n_ro_checked++;
      // The parity page read back.
      begin
        idn_cmd rb = mk(IDN_OPC_READ, dies[n-1], PLANES_ALL, blk, 4 + c, '0, t);
        do_cmd(rb, 0);
      end
    end
    chk_ctx_all($sformatf("%s: at the end", what));
  endtask

  task body();
    idn_cmd ros[$];
    n = stripe_n();
    fast_nand();
    env.sb.expect_err_irq = 1000;  // XOR_POISON of the cut accumulates
    xor_irq_on();
    // Round 0: a random moment.
    traffic(BLK, ros);
    env.wait_core($urandom_range(5000, 800));
    cut("round 0 (random moment)");
    after(BLK + 1, "round 0");
    // Round 1: while a read-out sweep runs.
    begin
      longint w0;
      logic [31:0] v;
      bit hit = 0;
      // AXI writes at 10 % ready: a read-out sweep lasts thousands of cycles.
      env.cfg.w_ready_pct = 10;
      traffic(BLK + 2, ros);
      w0 = env.evif.ccyc;
      while (!hit && env.evif.ccyc - w0 < 400_000) begin
        for (int c = 0; c < NCTX && !hit; c++) begin
          rd_ctx(c, v);
          // A read-out or fill: busy on an idle context with count zero.
          if (v[2] && v[1:0] == 2'(idn_xor_model::ST_IDLE) && v[24:16] == 0) hit = 1;
        end
        if (env.fw.n_outstanding == 0) break;
      end
      if (!hit) idn_env_log::err("xor", "round 1: no read-out sweep seen before the reset");
      cut("round 1 (during a read-out sweep)", 1);
      env.cfg.w_ready_pct = 80;
      after(BLK + 3, "round 1");
    end
    $display("IDN-MEASURE xor_reset: 2 resets under XOR traffic, %0d read-outs compared",
             n_ro_checked);
    report();
  endtask
endclass

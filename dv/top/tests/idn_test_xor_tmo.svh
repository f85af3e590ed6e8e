// idn_test_xor_tmo: a die timeout and a channel reset of accumulating reads (XOR engine
// chapter, Integration, Errors; recovery engine chapter, timeout of a read; XOR test plan,
// Top level, Aborts and poisons). Die 0 is on channel 0 with die 1; die X is the first die of
// channel 1. Read timeout 20,000 cycles, channel reset 1,200.
//   timeout: an accumulating read of die 0 (after a read of die X with clear) whose die
//            never becomes ready (die model injection) completes TIMEOUT; its accumulate
//            ends without its last word, so the context is poisoned and the read-out posted
//            behind it completes XOR_POISONED and moves no data (no hang: its count falls);
//            CH_RESET and XOR_POISON on the error interrupt; XOR_CTX poisoned, count zero; a
//            plain read of die 1 posted during the hang completes with its data.
//   reset:   a plain read of die 0 hangs; an accumulating read of die 1 (tR 15,000) is in its
//            array read when the channel reset for the timeout comes: the reset cuts it, it is
//            issued again (its confirm seen twice) and completes OK; the stripe (die X with
//            clear, die 1) is read out equal bit for bit to the XOR of the programmed data:
//            its sectors accumulated exactly once, the context not poisoned.
// Then a stripe with clear over die 0 and die X is exact, and every buffer slot is free.
class idn_test_xor_tmo extends idn_test_base;
  localparam int unsigned BLK = 80;
  localparam logic [7:0] OP_READ2 = 8'h30;
  localparam logic [1:0] PLANES_ALL = (CFG.PLANES > 1) ? 2'b11 : 2'b01;
  localparam int unsigned CTX = idn_xor_model::NCTX - 1;
  int unsigned t = CFG.T_MAX;
  int unsigned dx = DPC;  // first die of channel 1
  idn_cmd p0[2], p1[2], px[2];  // programmed pages 0 and 1 of die 0, die 1, die X

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;
    env.cfg.fixed_lat_cyc = 20;
    env.set_watchdog(4_000_000);
  endfunction

  task set_tmo(idn_tmo_e k, int unsigned v);
    env.regs.write(idn_reg_model::TMO0 + 16'(4 * k), v);
  endtask

  function idn_cmd mk_xr(int unsigned die, int unsigned pg, bit clear);
    idn_cmd c = mk(IDN_OPC_READ, die, PLANES_ALL, BLK, pg, '0, t);
    c.feat_addr = idn_xor_fw::ctl(CTX, IDN_XOP_ACC, clear);
    return c;
  endfunction

  function void expect_tmo(idn_cmd c);
    c.exp_status  = IDN_ST_TIMEOUT;
    c.chk_result  = 0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
  endfunction

  task chk_free(string when);
    env.wait_core(300);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  // Confirm commands (30h) on die d after core cycle from.
  function int unsigned n_confirm(int unsigned d, longint from);
    int unsigned k = 0;
    foreach (env.refm.die[d].cmd_log[j])
    if (env.refm.die[d].cmd_log[j].cyc > from && env.refm.die[d].cmd_log[j].op == OP_READ2) k++;
    return k;
  endfunction

  task wait_irq(int unsigned bit_i, string what, longint limit = 100_000);
    longint t0 = env.evif.ccyc;
    while (!env.fw.err_irq_seen[bit_i] && env.evif.ccyc - t0 < limit) env.wait_core(20);
    if (!env.fw.err_irq_seen[bit_i])
      idn_env_log::err("xor", $sformatf("%s: no error interrupt with bit %0d", what, bit_i));
  endtask

  // A read-out of the context compared with the XOR of the programs' data (computed here).
  function void cmp_ro(idn_cmd ro, idn_cmd a, idn_cmd b, string what);
    int unsigned bad = 0;
    if (ro.cpl[1] != IDN_ST_OK) begin
      idn_env_log::err("xor", $sformatf("%s: %s did not complete OK", what, ro.str()));
      return;
    end
    foreach (a.wdata[j]) if (env.mem.rd8(ro.host_addr(j)) != (a.wdata[j] ^ b.wdata[j])) bad++;
    if (bad != 0)
      idn_env_log::err(
          "xor", $sformatf(
          "%s: %0d of %0d read-out bytes differ from the XOR", what, bad, a.wdata.size()));
    else
      idn_env_log::info("xor", $sformatf("%s: %0d bytes equal bit for bit", what, a.wdata.size()));
  endfunction

  task part_timeout();
    idn_cmd ma, mh, ro, r1;
    string what = "timeout of an accumulating read";
    env.fw.err_irq_seen = 0;
    env.refm.die[0].hang_read = 1;
    ma = mk_xr(dx, 0, 1);
    mh = mk_xr(0, 0, 0);
    env.fw.submit(ma, 0, -1, 0);
    env.fw.submit(mh, 0, -1, 0);
    expect_tmo(mh);
    env.refm.xor_cancel(mh, "die timeout");
    ro = idn_xor_fw::readout(CTX, full_mask(PLANES_ALL));
    env.fw.submit(ro, 0, -1, 0);
    if (ro.exp_status != IDN_ST_XOR_POISONED)
      idn_env_log::err("xor", $sformatf("%s: the read-out not predicted XOR_POISONED", what));
    env.fw.doorbell(0);
    env.wait_core(12000);
    r1 = mk(IDN_OPC_READ, 1 % NUM_DIES, PLANES_ALL, BLK, 0, '0, t);
    env.fw.submit(r1, 1);
    wait_done(mh);
    wait_done(ro);
    wait_done(r1);
    env.fw.wait_idle();
    wait_irq(idn_reg_model::IRQ_CH_RESET, what);
    wait_irq(idn_reg_model::IRQ_XOR_POISON, what);
    env.xfw.check_ctx(CTX, what);
    chk_free(what);
  endtask

  task part_reset();
    idn_cmd rh, ma, mc, ro;
    longint t0, t_r1 = env.refm.die[1].t_r;
    int unsigned nc;
    string what = "channel reset of an accumulating read";
    env.fw.err_irq_seen = 0;
    env.refm.die[0].hang_read = 1;
    t0 = env.evif.ccyc;
    rh = mk(IDN_OPC_READ, 0, PLANES_ALL, BLK, 1, '0, t);
    env.fw.submit(rh, 1);
    expect_tmo(rh);
    while (n_confirm(0, t0) == 0 && env.evif.ccyc - t0 < 100_000) env.wait_core(10);
    env.wait_core(6000);
    env.refm.die[1].t_r = 15_000;
    t0 = env.evif.ccyc;
    ma = mk_xr(dx, 1, 1);
    mc = mk_xr(1, 1, 0);
    ro = idn_xor_fw::readout(CTX, full_mask(PLANES_ALL));
    env.fw.submit(ma, 0, -1, 0);
    env.fw.submit(mc, 0, -1, 0);
    env.fw.submit(ro, 0, -1, 0);
    env.fw.doorbell(0);
    wait_done(rh);
    wait_done(mc);
    wait_done(ro);
    env.fw.wait_idle();
    env.refm.die[1].t_r = t_r1;
    nc = n_confirm(1, t0);
    idn_env_log::info("xor", $sformatf("%s: %0d read confirms on die 1", what, nc));
    if (nc < 2)
      idn_env_log::err(
          "xor", $sformatf(
          "%s: the accumulating read was not cut and issued again (%0d confirms)", what, nc));
    wait_irq(idn_reg_model::IRQ_CH_RESET, what);
    cmp_ro(ro, px[1], p1[1], what);
    env.xfw.check_ctx(CTX, what);
    chk_free(what);
  endtask

  task body();
    idn_cmd ma, mb, ro;
    env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout, XOR_POISON
    fast_nand(800, 2000, 4000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    set_tmo(IDN_TMO_READ, 20000);
    set_tmo(IDN_TMO_PROG, 40000);
    env.sync_ctl();
    env.xfw.irq_on();
    for (int pg = 0; pg < 2; pg++) begin
      p0[pg] = mk(IDN_OPC_PROGRAM, 0, PLANES_ALL, BLK, pg, '0, t);
      p1[pg] = mk(IDN_OPC_PROGRAM, 1 % NUM_DIES, PLANES_ALL, BLK, pg, '0, t);
      px[pg] = mk(IDN_OPC_PROGRAM, dx, PLANES_ALL, BLK, pg, '0, t);
      env.fw.submit(p0[pg], 1);
      env.fw.submit(p1[pg], 2);
      env.fw.submit(px[pg], 3);
    end
    env.fw.wait_idle();
    part_timeout();
    part_reset();
    // A stripe with clear over die 0 and die X: both work again, the context is clean.
    ma = mk_xr(0, 0, 1);
    mb = mk_xr(dx, 0, 0);
    ro = idn_xor_fw::readout(CTX, full_mask(PLANES_ALL));
    env.fw.submit(ma, 0, -1, 0);
    env.fw.submit(mb, 0, -1, 0);
    env.fw.submit(ro, 0, -1, 0);
    env.fw.doorbell(0);
    env.fw.wait_idle();
    cmp_ro(ro, p0[0], px[0], "stripe after the timeouts");
    env.xfw.check_ctx(CTX, "at the end");
    chk_free("at the end");
    $display("IDN-MEASURE xor_tmo: 2 timeouts, read-outs compared: 2");
  endtask
endclass

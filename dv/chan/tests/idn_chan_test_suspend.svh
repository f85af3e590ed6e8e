// chan_suspend: a long program on die 0, then a suspend operation (opcodes 61h and D2h set
// in the opcode table, CTRL.SUSP_EN set): the die must be suspended (SUSPENDED event, status
// CSP), a read of die 0 runs while it is suspended, then a resume operation (RESUMED event)
// lets the program finish with OP_DONE and the right page contents. The suspend and resume
// operations carry the program's tags and planes.
class idn_chan_test_suspend extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec p, s, r, m;
    longint t0;
    ctl.opt[IDN_OPT_SUSPEND] = '{en: 1'b1, code: 8'h61};
    ctl.opt[IDN_OPT_RESUME] = '{en: 1'b1, code: 8'hD2};
    ctl.susp_en = 1'b1;
    ctl.tmo[IDN_TMO_PROG] = 400000;
    apply();
    env.phy.die[0].t_prog = 40000;
    env.max_out = 3;
    fill_page(0, 80, 1, 2);
    p = mk_prog(0, 2'b01, 81, 0, smask_of(2'b01, 1'b0));
    env.issue(p);
    t0 = env.cyc;
    while (!(env.phy.die[0].arr_busy && env.phy.die[0].arr_kind == idn_nand_die::A_PROG) &&
           env.cyc - t0 < 100000)
      @(negedge env.vif.clk);
    // The scheduler suspends only after the minimum run time (SUSP_CTRL).
    repeat (2 * ctl.susp_min_run) @(negedge env.vif.clk);
    s = mk(IDN_NOP_SUSPEND, 0, p.op.plane_mask, p.op.block, p.op.page);
    s.op.tag = p.op.tag;
    env.issue(s);
    t0 = env.cyc;
    while (!s.done && env.cyc - t0 < 20000) @(negedge env.vif.clk);
    if (!s.done || !env.phy.die[0].suspended) env.err("program not suspended");
    r = mk_read(0, 2'b10, 80, 2, smask_of(2'b10, 1'b0));
    env.issue(r);
    t0 = env.cyc;
    while (!r.done && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    if (!r.done) env.err("read during the suspend did not complete");
    if (p.done) env.err("program completed while suspended");
    m = mk(IDN_NOP_RESUME, 0, p.op.plane_mask, p.op.block, p.op.page);
    m.op.tag = p.op.tag;
    env.issue(m);
    env.wait_idle();
    if (env.phy.die[0].n_susp != 1 || env.phy.die[0].n_resume != 1)
      env.err($sformatf(
              "die 0: %0d suspends, %0d resumes", env.phy.die[0].n_susp, env.phy.die[0].n_resume));
  endtask
endclass

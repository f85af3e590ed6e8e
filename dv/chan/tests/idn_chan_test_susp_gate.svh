// chan_susp_gate: a suspend goes to a die only in the busy phase of its program, as R/B#
// shows it: T_WB is "last command beat to R/B# or status valid" (interface and registers
// chapters), and a suspend needs the die in the busy phase of a program or erase (sequencer
// chapter). CTRL.SUSP_EN with the SUSPEND (61h) and RESUME (D1h) entries enabled, SUSP_CTRL
// minimum run 100, T_WB 40; the test plays the die scheduler. Checks, from the die model's
// command log and the R/B# pin of the PHY interface: a 61h comes at least T_WB + 4 cycles
// (the R/B# synchronizer, interface chapter) after the die's last confirm or resume command
// and with R/B# low for at least 4 cycles.
// 1. A program of two sectors (tPROG 15,000); its suspend is posted during its data input
//    (as the scheduler does after the minimum run): the die is suspended (SUSPENDED, status
//    CSP), a read of the die runs, RESUME; a second suspend posted as soon as RESUMED is
//    seen must wait for R/B# after the D1h likewise; then RESUME, and the program completes
//    with its data in the die.
// 2. A program (tPROG 1,000, first poll at 3,000) that has finished: a suspend posted 300
//    cycles after its R/B# rose finds nothing to suspend; no 61h reaches the die, no
//    SUSPENDED comes, and the program completes.
class idn_chan_test_susp_gate extends idn_chan_test;
  localparam int unsigned RB_LAT = 4;
  longint rb_low_since = -1;  // PHY cycle from which die 0's R/B# pin is low (-1: high)
  longint rb_rise = -1;  // PHY cycle of die 0's last R/B# rise

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  task automatic watch_rb();
    bit last = 1'b1;
    forever begin
      @(posedge env.vif.clk);
      if (env.phy.vif.rb_n[0] !== last) begin
        last = env.phy.vif.rb_n[0];
        if (!last) rb_low_since = env.phy.cyc;
        else begin
          rb_low_since = -1;
          rb_rise = env.phy.cyc;
        end
      end
    end
  endtask

  // Cycle of the last command c to die 0 before cycle upto, at or after cycle from.
  function longint cmd_before(logic [7:0] c, longint from, longint upto);
    longint t = -1;
    foreach (env.phy.die[0].cmd_log[i])
    if (env.phy.die[0].cmd_log[i].op == c && env.phy.die[0].cmd_log[i].cyc >= from &&
        env.phy.die[0].cmd_log[i].cyc < upto)
      t = env.phy.die[0].cmd_log[i].cyc;
    return t;
  endfunction

  // Wait for the 61h of suspend s (or its end); check it against the command that began the
  // busy phase (c at or after from) and against R/B#.
  task automatic check_61h(idn_chan_op_rec s, logic [7:0] c, longint from, string what);
    longint t0 = env.cyc, t61, tc;
    int unsigned n = env.phy.die[0].cmd_log.size();
    logic [7:0] c61 = ctl.opt[IDN_OPT_SUSPEND].code;
    t61 = -1;
    while (t61 < 0 && !s.done && env.cyc - t0 < 100000) begin
      @(posedge env.vif.clk);
      if (env.phy.die[0].cmd_log.size() != n) begin
        n = env.phy.die[0].cmd_log.size();
        if (env.phy.die[0].cmd_log[n-1].op == c61) begin
          t61 = env.phy.die[0].cmd_log[n-1].cyc;
          if (rb_low_since < 0 || t61 - rb_low_since < RB_LAT)
            env.err($sformatf(
                    "%s: 61h with R/B# %s",
                    what,
                    (rb_low_since < 0) ? "high" : $sformatf(
                        "low for %0d cycles", t61 - rb_low_since
                    )
                    ));
        end
      end
    end
    if (t61 < 0) begin
      env.err($sformatf("%s: no 61h", what));
      return;
    end
    tc = cmd_before(c, from, t61);
    if (tc < 0) env.err($sformatf("%s: no %02Xh before the 61h", what, c));
    else if (t61 - tc < ctl.tim[IDN_TIM_WB] + RB_LAT)
      env.err($sformatf(
              "%s: 61h %0d cycles after the %02Xh, T_WB + %0d = %0d required",
              what,
              t61 - tc,
              c,
              RB_LAT,
              ctl.tim[IDN_TIM_WB] + RB_LAT
              ));
  endtask

  task automatic wait_done(idn_chan_op_rec r, longint lim, string what);
    longint t0 = env.cyc;
    while (!r.done && env.cyc - t0 < lim) @(negedge env.vif.clk);
    if (!r.done) env.err($sformatf("%s did not complete in %0d cycles", what, lim));
  endtask

  virtual task body();
    idn_chan_op_rec p, s, r, m;
    idn_pkg::idn_smask_t sm;
    logic [7:0] c10 = ctl.opt[IDN_OPT_PROG_2].code;
    logic [7:0] c61 = 8'h61;
    logic [7:0] cd1 = 8'hD1;
    longint t0;
    int unsigned n61;
    ctl.opt[IDN_OPT_SUSPEND] = '{en: 1'b1, code: c61};
    ctl.opt[IDN_OPT_RESUME] = '{en: 1'b1, code: cd1};
    ctl.susp_en = 1'b1;
    ctl.susp_min_run = 100;
    ctl.tim[IDN_TIM_WB] = 40;
    ctl.tmo[IDN_TMO_PROG] = 400000;
    ctl.tim[IDN_TIM_POLL_P] = 7500;
    apply();
    fork
      watch_rb();
    join_none
    env.max_out = 3;

    // 1. Suspend posted during the data input, and again right after the resume.
    env.phy.die[0].cmd_log.delete();
    env.phy.die[0].t_prog = 15000;
    fill_page(0, 30, 1, 2);
    sm = '0;
    sm[0] = 1'b1;
    sm[1] = 1'b1;
    p = mk_prog(0, 2'b01, 31, 0, sm);
    env.issue(p);
    t0 = env.cyc;
    while (env.phy.die[0].n_din_prog == 0 && env.cyc - t0 < 20000) @(negedge env.vif.clk);
    if (env.phy.die[0].n_din_prog == 0) begin
      env.err("no data input of the program");
      return;
    end
    s = mk(IDN_NOP_SUSPEND, 0, p.op.plane_mask, p.op.block, p.op.page);
    s.op.tag = p.op.tag;
    env.issue(s);
    check_61h(s, c10, p.t_pres - 10, "suspend posted during the data input");
    wait_done(s, 20000, "suspend");
    if (!env.phy.die[0].suspended) env.err("program not suspended in the die");
    r = mk_read(0, 2'b10, 30, 2, smask_of(2'b10, 1'b0));
    env.issue(r);
    wait_done(r, 100000, "read during the suspend");
    if (p.done) env.err("program completed while suspended");
    m = mk(IDN_NOP_RESUME, 0, p.op.plane_mask, p.op.block, p.op.page);
    m.op.tag = p.op.tag;
    env.issue(m);
    wait_done(m, 20000, "resume");
    s = mk(IDN_NOP_SUSPEND, 0, p.op.plane_mask, p.op.block, p.op.page);
    s.op.tag = p.op.tag;
    env.issue(s);
    check_61h(s, cd1, m.t_pres - 10, "suspend posted at the RESUMED event");
    wait_done(s, 20000, "second suspend");
    m = mk(IDN_NOP_RESUME, 0, p.op.plane_mask, p.op.block, p.op.page);
    m.op.tag = p.op.tag;
    env.issue(m);
    env.wait_idle();
    if (env.phy.die[0].n_susp != 2 || env.phy.die[0].n_resume != 2)
      env.err($sformatf(
              "die 0: %0d suspends, %0d resumes, 2 expected",
              env.phy.die[0].n_susp,
              env.phy.die[0].n_resume
              ));

    // 2. Suspend posted after the program has finished: nothing to suspend.
    env.phy.die[0].t_prog   = 1000;
    ctl.tim[IDN_TIM_POLL_P] = 3000;
    apply();
    env.phy.die[0].cmd_log.delete();
    p = mk_prog(0, 2'b01, 32, 0, sm);
    env.issue(p);
    t0 = env.cyc;
    while (!(env.phy.die[0].arr_busy && env.phy.die[0].arr_kind == idn_nand_die::A_PROG) &&
           env.cyc - t0 < 20000)
      @(negedge env.vif.clk);
    // R/B# falls after the 10h and rises at the end of the program.
    while (rb_low_since < 0 && env.cyc - t0 < 20000) @(negedge env.vif.clk);
    while (rb_low_since >= 0 && env.cyc - t0 < 20000) @(negedge env.vif.clk);
    if (p.done || rb_low_since >= 0 || !env.phy.die[0].array_ready()) begin
      env.err("the program did not wait for its first poll with R/B# high");
      return;
    end
    repeat (300) @(negedge env.vif.clk);
    n61 = 0;
    s = mk(IDN_NOP_SUSPEND, 0, p.op.plane_mask, p.op.block, p.op.page);
    s.op.tag = p.op.tag;
    env.issue(s);
    t0 = env.cyc;
    while (!p.done && !s.done && env.cyc - t0 < 20000) @(negedge env.vif.clk);
    repeat (2000) @(negedge env.vif.clk);
    foreach (env.phy.die[0].cmd_log[i])
      if (env.phy.die[0].cmd_log[i].op == c61 && env.phy.die[0].cmd_log[i].cyc > rb_rise) n61++;
    if (n61 != 0)
      env.err($sformatf(
              "suspend sent to a die whose R/B# had risen %0d cycles earlier (nothing to suspend)",
              cmd_before(
                  c61, rb_rise, env.phy.cyc + 1
              ) - rb_rise
              ));
    if (s.done) begin
      env.err("SUSPENDED reported for a program that had finished");
      m = mk(IDN_NOP_RESUME, 0, p.op.plane_mask, p.op.block, p.op.page);
      m.op.tag = p.op.tag;
      env.issue(m);
    end else begin
      // The suspend is dropped without an event: the test retires it.
      env.give_up(s);
    end
    env.wait_idle();
    if (!p.done || p.n_od != 1) env.err("the finished program did not complete");
  endtask
endclass

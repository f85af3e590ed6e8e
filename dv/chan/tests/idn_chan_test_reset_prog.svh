// chan_reset_prog: a channel reset in the middle of a program's data input. A read on die 1
// never ends (its die hangs); a two-plane full-page program on die 0 is issued so that the
// read's timeout expires halfway through the program's data input. The specification's
// order: the TIMEOUT event at once, the running bus job (the program's data input and its
// confirms) finishes, the contexts are flushed (the program, then in its array time, gets
// no further event: at most its DATA_DONE), FFh to every die, RESET_DONE. Checks: the
// TIMEOUT falls between the program's first and last data-in beat; every slot of the
// program is freed exactly once, each after its data was read (the frees of the free sink
// and the sequencer's assertions); the program reports no OP_DONE and at most one
// DATA_DONE; then a program and its read-back on die 0 and reads on every die work.
class idn_chan_test_reset_prog extends idn_chan_test;
  longint din_first, din_last;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  task monitor();
    forever begin
      phy_req_t p;
      @(negedge env.vif.clk);
      #2;
      p = env.phy.vif.req;
      if (env.vif.rst_n && (|p.we) && !p.cle && !p.ale && !p.ce_n[0]) begin
        if (din_first == 0) din_first = env.cyc;
        din_last = env.cyc;
      end
    end
  endtask

  virtual task body();
    idn_chan_op_rec rd, pr;
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    int unsigned nsect = 2 * SPP;
    longint din = longint'(nsect * idn_area_bytes(CFG, t) / CFG.PHY_BEATS);
    longint tmo = 3 * din;
    longint t0;
    ctl.tmo[IDN_TMO_READ] = IDN_TMR_W'(tmo);
    apply();
    fork
      monitor();
    join_none
    fill_page(1, 3, 0, 5);
    env.phy.die[1].hang_read = 1;
    rd = mk_read(1, 2'b01, 3, 5, smask_of(2'b01, 1'b0));
    rd.expect_timeout = 1;
    env.issue(rd);
    t0 = env.cyc;
    while (env.phy.die[1].t_confirm <= t0 && env.cyc < t0 + 20000) @(negedge env.vif.clk);
    if (env.phy.die[1].t_confirm <= t0) begin
      env.err("the read on die 1 was never confirmed");
      return;
    end
    // The data input starts a few hundred cycles after the program is issued (T_ADL).
    while (env.cyc < env.phy.die[1].t_confirm + tmo - din / 2) @(negedge env.vif.clk);
    din_first = 0;
    pr = mk_prog(0, 2'b11, 12, 4, smask_of(2'b11, 1'b0), t);
    env.issue(pr);
    while (rd.n_to == 0 && env.cyc < t0 + 4 * tmo + 100000) @(negedge env.vif.clk);
    if (rd.n_to == 0) begin
      env.err("no TIMEOUT event for the read");
      return;
    end
    while (env.n_rst_done == 0 && env.cyc < rd.t_done + 10 * ND * ctl.tim[IDN_TIM_RST] + 100000)
      @(negedge env.vif.clk);
    if (env.n_rst_done != 1) begin
      env.err($sformatf("%0d RESET_DONE events after the timeout", env.n_rst_done));
      return;
    end
    $display("IDN-MEASURE chan_reset_prog: data input cycles %0d..%0d, TIMEOUT at %0d, %s %0d",
             din_first, din_last, rd.t_done, "RESET_DONE at", env.t_rst_done);
    if (din_first == 0 || rd.t_done <= din_first || rd.t_done >= din_last)
      env.err($sformatf(
              "TIMEOUT at cycle %0d, not inside the data input (%0d..%0d)",
              rd.t_done,
              din_first,
              din_last
              ));
    if (env.t_rst_done <= din_last)
      env.err("RESET_DONE before the end of the program's data input");
    if (pr.n_od != 0 || pr.n_dd > 1)
      env.err($sformatf(
              "%s: %0d OP_DONE, %0d DATA_DONE after being flushed", pr.str(), pr.n_od, pr.n_dd));
    // Every slot of the program freed by now (the data input ran to its confirm).
    foreach (pr.slots[k])
      if (env.prog_owner.exists(int'(pr.slots[k])))
        env.err($sformatf("%s: slot %0d not freed at RESET_DONE", pr.str(), pr.slots[k]));
    env.give_up(pr);
    // The channel works again: a program on die 0 read back, reads on every die.
    pr = mk_prog(0, 2'b11, 12, 5, smask_of(2'b11, 1'b0), t);
    env.issue(pr);
    env.wait_idle();
    env.issue(mk_read(0, 2'b11, 12, 5, pr.op.sect_mask, t));
    for (int d = 1; d < ND; d++) begin
      fill_page(d, 6, 0, 2);
      env.issue(mk_read(d, 2'b01, 6, 2, smask_of(2'b01, 1'b0)));
    end
    env.wait_idle();
  endtask
endclass

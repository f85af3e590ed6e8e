// chan_timeout: a die that never becomes ready after a page read. The read must end with a
// TIMEOUT event no earlier than the read timeout after it was accepted and no later than the
// timeout after its confirm plus two poll intervals and a margin. Then the channel resets:
// every die receives a reset command, RESET_DONE follows no earlier than T_RST after the
// last one, and reads on every die work. Then a program that never ends times out on the
// (different) program limit, the channel resets again and reads work again.
class idn_chan_test_timeout extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec r;
    int unsigned n0[ND];
    longint tmo, t_last;
    tmo = 20000;
    ctl.tmo[IDN_TMO_READ] = IDN_TMR_W'(tmo);
    apply();
    foreach (n0[d]) n0[d] = env.phy.die[d].n_reset;
    fill_page(0, 2, 0, 3);
    env.phy.die[0].hang_read = 1;
    r = mk_read(0, 2'b01, 2, 3, smask_of(2'b01, 1'b0));
    r.expect_timeout = 1;
    env.issue(r);
    while (r.n_to == 0 && env.cyc < 4 * tmo) @(negedge env.vif.clk);
    if (r.n_to == 0) begin
      env.err("no TIMEOUT event");
      return;
    end
    if (r.t_done < r.t_acc + tmo)
      env.err($sformatf(
              "TIMEOUT %0d cycles after the read was accepted, limit %0d", r.t_done - r.t_acc, tmo
              ));
    if (r.t_done > env.phy.die[0].t_confirm + tmo + 2 * ctl.tim[IDN_TIM_POLL_I] + 2000)
      env.err($sformatf(
              "TIMEOUT %0d cycles after the read confirm, limit %0d",
              r.t_done - env.phy.die[0].t_confirm,
              tmo
              ));
    while (env.n_rst_done == 0 && env.cyc < r.t_done + 10 * ND * ctl.tim[IDN_TIM_RST] + 20000)
      @(negedge env.vif.clk);
    if (env.n_rst_done != 1) begin
      env.err($sformatf("%0d RESET_DONE events after the timeout", env.n_rst_done));
      return;
    end
    t_last = 0;
    for (int d = 0; d < ND; d++) begin
      if (env.phy.die[d].n_reset != n0[d] + 1)
        env.err($sformatf(
                "die %0d received %0d reset commands in the channel reset",
                d,
                env.phy.die[d].n_reset - n0[d]
                ));
      if (env.phy.die[d].t_reset > t_last) t_last = env.phy.die[d].t_reset;
      if (!env.phy.die[d].ready()) env.err($sformatf("die %0d busy at RESET_DONE", d));
    end
    if (env.t_rst_done < t_last + ctl.tim[IDN_TIM_RST])
      env.err($sformatf(
              "RESET_DONE %0d cycles after the last reset command, T_RST %0d",
              env.t_rst_done - t_last,
              ctl.tim[IDN_TIM_RST]
              ));
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 4, 1, 9);
      env.issue(mk_read(d, 2'b10, 4, 9, smask_of(2'b10, 1'b0)));
    end
    env.wait_idle();
    // A program that never ends on the last die times out on the program limit.
    tmo = 30000;
    ctl.tmo[IDN_TMO_PROG] = IDN_TMR_W'(tmo);
    apply();
    env.phy.die[ND-1].hang_prog = 1;
    r = mk_prog(ND - 1, 2'b01, 5, 0, smask_of(2'b01, 1'b0));
    r.expect_timeout = 1;
    env.issue(r);
    while (r.n_to == 0 && env.cyc < r.t_pres + 4 * tmo + 100000) @(negedge env.vif.clk);
    if (r.n_to == 0) begin
      env.err("no TIMEOUT event for the program");
      return;
    end
    if (r.t_done < r.t_acc + tmo ||
        r.t_done > env.phy.die[ND-1].t_confirm + tmo + 2 * ctl.tim[IDN_TIM_POLL_I] + 2000)
      env.err($sformatf(
              "program TIMEOUT %0d cycles after acceptance, %0d after the confirm",
              r.t_done - r.t_acc,
              r.t_done - env.phy.die[ND-1].t_confirm
              ));
    while (env.n_rst_done < 2 && env.cyc < r.t_done + 10 * ND * ctl.tim[IDN_TIM_RST] + 20000)
      @(negedge env.vif.clk);
    if (env.n_rst_done != 2) env.err("no RESET_DONE after the program timeout");
    // The program slots go back to the pool: the program was cut.
    foreach (r.slots[k]) begin
      if (env.prog_owner.exists(int'(r.slots[k]))) begin
        env.prog_owner.delete(int'(r.slots[k]));
        env.pool.push_back(r.slots[k]);
      end
    end
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 4, 0, 10);
      env.issue(mk_read(d, 2'b01, 4, 10, smask_of(2'b01, 1'b0)));
    end
    env.wait_idle();
  endtask
endclass

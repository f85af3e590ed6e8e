// chan_reset_confirm: a channel reset whose flush comes at a program's or an erase's last
// confirm. A read on die 1 never ends (its die hangs); a one-plane two-sector program (then
// an erase) on die 0 is issued so that the read's timeout expires d cycles before the
// operation's DATA_DONE would come (d calibrated by one program and one erase without a
// reset), d swept from after the DATA_DONE through the last cycles of the start job to the
// start job's grant. The flush follows the running job's end. Expected (sequencer chapter,
// Events and Timeout and channel reset: DATA_DONE when the last confirm was issued, 10h or
// D0h; the flush waits for every DATA_DONE owed): the operation reports its DATA_DONE before
// RESET_DONE exactly when its confirm reached the die before the first FFh (the die's
// command log), and at most one; every slot of the program is freed by RESET_DONE. Also
// the calibration erase reports one DATA_DONE before its OP_DONE. At least four rounds must
// have the TIMEOUT before the DATA_DONE of a confirmed operation (the flush aimed at it).
// Then both dies serve a program, its read-back and an erase.
class idn_chan_test_reset_confirm extends idn_chan_test;
  localparam logic [7:0] OP_PROG2 = 8'h10;
  localparam logic [7:0] OP_ERASE2 = 8'hD0;
  localparam logic [7:0] OP_RST = 8'hFF;
  int unsigned n_hit, n_aim;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // The confirm op came on die 0 before its first FFh (both since the log was cleared).
  function bit confirm_first(logic [7:0] op);
    foreach (env.phy.die[0].cmd_log[j]) begin
      if (env.phy.die[0].cmd_log[j].op == OP_RST) return 0;
      if (env.phy.die[0].cmd_log[j].op == op) return 1;
    end
    return 0;
  endfunction

  function idn_chan_op_rec mk_op(bit erase, int unsigned k);
    if (erase) return mk(IDN_NOP_ERASE, 0, 2'b01, 20 + k);
    return mk_prog(0, 2'b01, 12, k, idn_pkg::idn_smask_t'(3), CFG.T_MIN);
  endfunction

  // Latency from the issue of a program (erase) on an idle die 0 to its DATA_DONE.
  task calibrate(bit erase, output longint lat);
    idn_chan_op_rec op = mk_op(erase, 15);
    longint t_iss;
    t_iss = env.cyc;
    env.issue(op);
    env.wait_idle();
    lat = (op.n_dd == 1) ? op.t_dd - t_iss : 0;
    if (op.n_dd != 1) env.err($sformatf("%s: %0d DATA_DONE events", op.str(), op.n_dd));
    else if (op.n_od != 1 || op.t_done < op.t_dd)
      env.err($sformatf("%s: OP_DONE at %0d, DATA_DONE at %0d", op.str(), op.t_done, op.t_dd));
  endtask

  task round(bit erase, int unsigned k, longint lat, longint tmo, int d);
    idn_chan_op_rec rd, op;
    longint t0, t_exp, t_iss;
    int unsigned n_rst = env.n_rst_done;
    bit conf, dd_first;
    fill_page(1, 3, 0, 5);
    env.phy.die[1].hang_read = 1;
    rd = mk_read(1, 2'b01, 3, 5, smask_of(2'b01, 1'b0), CFG.T_MIN);
    rd.expect_timeout = 1;
    t0 = env.cyc;
    env.issue(rd);
    while (env.phy.die[1].t_confirm <= t0 && env.cyc < t0 + 20000) @(negedge env.vif.clk);
    if (env.phy.die[1].t_confirm <= t0) begin
      env.err("the read on die 1 was never confirmed");
      return;
    end
    t_exp = env.phy.die[1].t_confirm + tmo;
    while (env.cyc < t_exp - lat + longint'(d)) @(negedge env.vif.clk);
    env.phy.die[0].cmd_log.delete();
    op = mk_op(erase, k);
    t_iss = env.cyc;
    env.issue(op);
    while (env.n_rst_done == n_rst && env.cyc < t0 + 4 * tmo + 100000) @(negedge env.vif.clk);
    if (env.n_rst_done != n_rst + 1 || rd.n_to != 1) begin
      env.err($sformatf(
              "round d %0d: %0d RESET_DONE, read TIMEOUT %0d", d, env.n_rst_done - n_rst, rd.n_to));
      return;
    end
    repeat (20) @(negedge env.vif.clk);
    // The timed-out read landed nothing: its slots go back to the pool (the scheduler would
    // issue the read again on them).
    foreach (rd.slots[i]) begin
      env.bufm.allowed.delete(int'(rd.slots[i]));
      env.read_owner.delete(int'(rd.slots[i]));
      env.pool.push_back(rd.slots[i]);
    end
    conf = confirm_first(erase ? OP_ERASE2 : OP_PROG2);
    dd_first = (op.n_dd != 0) && (op.t_dd < env.t_rst_done);
    $display("IDN-MEASURE chan_reset_confirm: %s d %0d: issued %0d, TIMEOUT %0d, %s %0d, %s",
             erase ? "erase" : "program", d, t_iss, rd.t_done, "RESET_DONE", env.t_rst_done,
             conf ? "confirm before FFh" : "no confirm before FFh");
    if (conf) n_hit++;
    // The flush aimed at the confirm: the TIMEOUT came before the DATA_DONE was queued.
    if (conf && dd_first && rd.t_done < op.t_dd) n_aim++;
    if (op.n_dd > 1) env.err($sformatf("%s: %0d DATA_DONE events", op.str(), op.n_dd));
    if (conf && !dd_first)
      env.err($sformatf(
              "%s (d %0d): confirm reached the die before the reset, no DATA_DONE before %s %0d",
              op.str(),
              d,
              "RESET_DONE at",
              env.t_rst_done
              ));
    if (!conf && dd_first)
      env.err(
          $sformatf(
          "%s (d %0d): DATA_DONE at %0d without its confirm before the reset", op.str(), d, op.t_dd
          ));
    if (!erase)
      foreach (op.slots[i])
        if (env.prog_owner.exists(int'(op.slots[i])))
          env.err($sformatf("%s: slot %0d not freed at RESET_DONE", op.str(), op.slots[i]));
    env.give_up(op);
    env.wait_idle();
  endtask

  virtual task body();
    longint lat_p, lat_e, tmo;
    int dp[$], de[$];
    fast_dies(600, 1500, 2500);
    apply();
    calibrate(0, lat_p);
    calibrate(1, lat_e);
    $display("IDN-MEASURE chan_reset_confirm: issue to DATA_DONE: program %0d, erase %0d", lat_p,
             lat_e);
    if (lat_p == 0) return;
    tmo = lat_p + 3000;
    ctl.tmo[IDN_TMO_READ] = IDN_TMR_W'(tmo);
    apply();
    // d: the expiry comes d cycles before the DATA_DONE would (negative: after it).
    dp = '{-30, -3, -1, 0, 1, 2, 3, 4, 5, 6, 8, 12, 20, int'(lat_p / 2), int'(lat_p - 10)};
    de = '{-30, -3, -1, 0, 1, 2, 3, 4, 5, 6, 8, 12, int'(lat_e - 10)};
    foreach (dp[i]) round(0, i, lat_p, tmo, dp[i]);
    // Without an erase DATA_DONE (reported above) there is no latency to aim at.
    if (lat_e != 0) foreach (de[i]) round(1, i, lat_e, tmo, de[i]);
    $display("IDN-MEASURE chan_reset_confirm: %0d rounds with the confirm before the reset, %s %0d",
             n_hit, "TIMEOUT before the DATA_DONE in", n_aim);
    if (n_aim < 4)
      env.err($sformatf(
              "the sweep missed its case: %0d rounds with the TIMEOUT before the %s",
              n_aim,
              "DATA_DONE of a confirmed operation"
              ));
    // The channel works again: a program on die 0 read back, an erase on each die.
    begin
      idn_chan_op_rec pr = mk_prog(0, 2'b01, 13, 0, smask_of(2'b01, 1'b0), CFG.T_MIN);
      env.issue(pr);
      env.wait_idle();
      env.issue(mk_read(0, 2'b01, 13, 0, pr.op.sect_mask, CFG.T_MIN));
      for (int d = 0; d < ND; d++) env.issue(mk(IDN_NOP_ERASE, d, 2'b01, 30));
      env.wait_idle();
    end
  endtask
endclass

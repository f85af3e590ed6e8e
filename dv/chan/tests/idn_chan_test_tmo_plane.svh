// chan_tmo_plane: a die that stays busy after the first plane's confirm of a two-plane read
// or program (it answers 32h or 11h by pulling R/B# low and never releasing it) must time
// out like a die that stays busy after the last confirm (registers chapter, Timeouts: "an
// operation still busy after its limit completes with TIMEOUT and resets its channel").
// Three phases, each followed by the channel reset (every die receives one FFh, RESET_DONE)
// and a read on every die that must complete:
// 1. A two-plane read of die 0 with the read limit 6,000: TIMEOUT between the limit and the
//    limit plus a margin of 100 cycles after its 32h.
// 2. The same read start of die 0 inserted into die 1's paused two-plane data output
//    (bus log: die 0's 32h after die 1's first data-out burst, die 1's read without
//    DATA_DONE at the TIMEOUT): TIMEOUT as in 1, then die 1's output resumes and its read
//    completes whole (DATA_DONE, every decode job, none dropped).
// 3. A two-plane program of the last die with the program limit 8,000 whose die stays busy
//    after 80h addr data 11h: TIMEOUT as in 1 after the 11h, no command but FFh to the die
//    after the 11h, and every slot of the program freed once.
class idn_chan_test_tmo_plane extends idn_chan_test;
  localparam longint HANG = 64'd1 << 40;  // t_dbsy of a die that never releases R/B#
  localparam longint MARGIN = 100;
  localparam longint WAIT = 30000;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // Cycle of the last command c to die d at or after cycle from (-1: none).
  function longint cmd_at(int d, logic [7:0] c, longint from = 0);
    longint t = -1;
    foreach (env.phy.die[d].cmd_log[i])
    if (env.phy.die[d].cmd_log[i].op == c && env.phy.die[d].cmd_log[i].cyc >= from)
      t = env.phy.die[d].cmd_log[i].cyc;
    return t;
  endfunction

  // TIMEOUT of r within WAIT cycles, between tmo and tmo + MARGIN after command c of its die.
  task automatic wait_tmo(idn_chan_op_rec r, logic [7:0] c, longint tmo, string what,
                          output bit ok);
    longint t0 = env.cyc, tc;
    ok = 0;
    while (r.n_to == 0 && env.cyc - t0 < WAIT) @(negedge env.vif.clk);
    tc = cmd_at(r.op.ldie, c, r.t_pres - 10);
    if (r.n_to == 0) begin
      env.err($sformatf(
              "%s: no TIMEOUT in %0d cycles (die %0d busy since its %02Xh at cycle %0d, limit %0d)",
              what,
              WAIT,
              r.op.ldie,
              c,
              tc,
              tmo
              ));
      return;
    end
    if (tc < 0) begin
      env.err($sformatf("%s: no %02Xh command to die %0d", what, c, r.op.ldie));
      return;
    end
    if (r.t_done < tc + tmo || r.t_done > tc + tmo + MARGIN)
      env.err($sformatf(
              "%s: TIMEOUT %0d cycles after the %02Xh, limit %0d (margin %0d)",
              what,
              r.t_done - tc,
              c,
              tmo,
              MARGIN
              ));
    ok = 1;
  endtask

  // A read that timed out before its data output landed no sector: its chain goes back to
  // the pool (the die scheduler's chain release).
  function void release_read(idn_chan_op_rec r);
    foreach (r.slots[k]) begin
      if (r.got_job[k]) env.err($sformatf("%s: decode job of a read that timed out", r.str()));
      env.bufm.allowed.delete(int'(r.slots[k]));
      env.read_owner.delete(int'(r.slots[k]));
      env.pool.push_back(r.slots[k]);
    end
  endfunction

  // The channel reset after a timeout: one FFh per die, then RESET_DONE.
  task automatic wait_reset(int unsigned n_before, int unsigned n0[ND], string what);
    longint t0 = env.cyc;
    while (env.n_rst_done == n_before && env.cyc - t0 < 10 * ND * ctl.tim[IDN_TIM_RST] + WAIT)
      @(negedge env.vif.clk);
    if (env.n_rst_done != n_before + 1) begin
      env.err($sformatf("%s: %0d RESET_DONE events", what, env.n_rst_done - n_before));
      return;
    end
    for (int d = 0; d < ND; d++)
      if (env.phy.die[d].n_reset != n0[d] + 1)
        env.err($sformatf(
                "%s: die %0d received %0d reset commands", what, d, env.phy.die[d].n_reset - n0[d]
                ));
  endtask

  // The other dies (and the one that hung) are served again: a read on every die.
  task automatic reads_all(int unsigned blk, logic [1:0] pm);
    for (int d = 0; d < ND; d++) begin
      for (int p = 0; p < 2; p++) fill_page(d, blk, p, 3);
      env.issue(mk_read(d, pm, blk, 3, smask_of(pm, 1'b1)));
    end
    env.wait_idle();
  endtask

  virtual task body();
    idn_chan_op_rec r, ra, p;
    int unsigned n0 [ND];
    int unsigned nr;
    longint tmo, t11;
    bit ok;
    int bi, ai;
    logic [7:0] c32 = ctl.opt[IDN_OPT_READ_2PLANE].code;
    logic [7:0] c11 = ctl.opt[IDN_OPT_PROG_2PLANE].code;
    logic [7:0] cff = ctl.opt[IDN_OPT_RESET].code;
    if (ND < 2) begin
      env.err("two dies needed");
      return;
    end
    env.max_out = 2;
    tmo = 6000;
    ctl.tmo[IDN_TMO_READ] = IDN_TMR_W'(tmo);
    apply();

    // 1. Two-plane read of die 0, busy for good after its 32h.
    foreach (n0[d]) n0[d] = env.phy.die[d].n_reset;
    nr = env.n_rst_done;
    for (int p = 0; p < 2; p++) fill_page(0, 20, p, 1);
    env.phy.die[0].t_dbsy = HANG;
    r = mk_read(0, 2'b11, 20, 1, smask_of(2'b11, 1'b0));
    r.expect_timeout = 1;
    env.issue(r);
    wait_tmo(r, c32, tmo, "two-plane read", ok);
    if (!ok) return;
    env.phy.die[0].t_dbsy = 0;
    wait_reset(nr, n0, "two-plane read");
    release_read(r);
    reads_all(21, 2'b11);

    // 2. The same read start inserted into die 1's paused two-plane data output.
    foreach (n0[d]) n0[d] = env.phy.die[d].n_reset;
    nr = env.n_rst_done;
    for (int d = 0; d < 2; d++) for (int p = 0; p < 2; p++) fill_page(d, 22, p, 2);
    env.phy.log_en = 1;
    env.phy.blog.delete();
    ra = mk_read(1, 2'b11, 22, 2, smask_of(2'b11, 1'b0));
    env.issue(ra);
    env.phy.die[1].n_dout_data = 0;
    begin
      longint t0 = env.cyc;
      while (env.phy.die[1].n_dout_data == 0 && env.cyc - t0 < WAIT) @(negedge env.vif.clk);
    end
    if (env.phy.die[1].n_dout_data == 0) begin
      env.err("die 1: no data output");
      return;
    end
    env.phy.die[0].t_dbsy = HANG;
    r = mk_read(0, 2'b11, 22, 2, smask_of(2'b11, 1'b0));
    r.expect_timeout = 1;
    env.issue(r);
    wait_tmo(r, c32, tmo, "two-plane read start inserted into die 1's output", ok);
    if (!ok) return;
    if (ra.n_dd != 0) env.err("die 1's read ended before die 0's TIMEOUT: no paused output");
    // Die 0's 32h in the bus log between two data-out bursts of die 1.
    bi = -1;
    ai = -1;
    foreach (env.phy.blog[i]) begin
      if (bi < 0 && env.phy.blog[i].die == 0 && !env.phy.blog[i].dout &&
          env.phy.blog[i].code == c32)
        bi = i;
      if (ai < 0 && env.phy.blog[i].die == 1 && env.phy.blog[i].dout) ai = i;
    end
    if (bi < 0 || ai < 0 || ai > bi)
      env.err($sformatf("die 0's 32h (log %0d) not inside die 1's output (log %0d)", bi, ai));
    env.phy.die[0].t_dbsy = 0;
    wait_reset(nr, n0, "inserted two-plane read start");
    release_read(r);
    begin
      longint t0 = env.cyc;
      while (!ra.done && env.cyc - t0 < WAIT) @(negedge env.vif.clk);
    end
    if (!ra.done || ra.n_dd != 1 || ra.n_jobs != ra.nsect || ra.n_drop != 0)
      env.err($sformatf(
              "die 1's paused read: done %0d, DATA_DONE %0d, jobs %0d of %0d (%0d dropped)",
              ra.done,
              ra.n_dd,
              ra.n_jobs,
              ra.nsect,
              ra.n_drop
              ));
    env.phy.log_en = 0;
    reads_all(23, 2'b01);

    // 3. Two-plane program of the last die, busy for good after its 11h.
    foreach (n0[d]) n0[d] = env.phy.die[d].n_reset;
    nr = env.n_rst_done;
    tmo = 8000;
    ctl.tmo[IDN_TMO_PROG] = IDN_TMR_W'(tmo);
    apply();
    env.phy.die[ND-1].t_dbsy = HANG;
    p = mk_prog(ND - 1, 2'b11, 24, 0, smask_of(2'b11, 1'b0));
    p.expect_timeout = 1;
    env.issue(p);
    begin
      longint t0 = env.cyc;
      // The plane 0 data input comes first.
      while (cmd_at(ND - 1, c11, t0) < 0 && env.cyc - t0 < WAIT) @(negedge env.vif.clk);
    end
    wait_tmo(p, c11, tmo, "two-plane program", ok);
    if (!ok) return;
    env.phy.die[ND-1].t_dbsy = 0;
    wait_reset(nr, n0, "two-plane program");
    // After the 11h the die received only the channel reset's FFh.
    t11 = cmd_at(ND - 1, c11, p.t_pres);
    foreach (env.phy.die[ND-1].cmd_log[i]) begin
      if (env.phy.die[ND-1].cmd_log[i].cyc > t11 && env.phy.die[ND-1].cmd_log[i].op != cff)
        env.err($sformatf(
                "command %02Xh to die %0d %0d cycles after its 11h, before the reset",
                env.phy.die[ND-1].cmd_log[i].op,
                ND - 1,
                env.phy.die[ND-1].cmd_log[i].cyc - t11
                ));
      if (env.phy.die[ND-1].cmd_log[i].cyc > t11) break;
    end
    // Every slot of the timed-out program is freed by the channel, once (the free sink
    // reports a slot freed twice or not owned by a program).
    foreach (p.slots[k])
      if (env.prog_owner.exists(int'(p.slots[k])))
        env.err($sformatf("slot %0d of the timed-out program not freed", p.slots[k]));
    reads_all(25, 2'b11);
  endtask
endclass

// chan_reset_pend: a channel reset flushes programs whose data input never ran. (a) Die 0
// runs a one-plane cache program whose cache register never becomes free (the die model's
// cache busy time is set beyond the test), and a two-plane program merged from two commands
// (one chain per plane) waits behind it in the die's pending register; a read on die 1
// that never ends times out. (b) Reads on die 1 time out again and again while a program on
// die 0 is issued a few cycles earlier each time, until one is accepted but its start job
// is not granted before the reset (the PHY model saw none of its data-in bytes). (c) With
// three or more dies, a program waits for the bus behind another die's two-plane data input
// when die 1's read times out in the middle of that data input. Checks:
// every slot of each flushed program is freed exactly once before RESET_DONE is seen (the
// free sink's ownership check and the sequencer's assertions); the flushed programs report
// no event (the scheduler completes them as CUT at RESET_DONE), the cache program its
// DATA_DONE only; then a program and its read-back on die 0 and reads on every die work.
class idn_chan_test_reset_pend extends idn_chan_test;
  localparam int unsigned TRIES = 24;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // Issue a read on die 1 that never ends and wait for its die to take the confirm.
  task automatic hang_read(output idn_chan_op_rec rd, output longint t_cf);
    longint t0 = env.cyc;
    env.phy.die[1].hang_read = 1;
    rd = mk_read(1, 2'b01, 3, 5, smask_of(2'b01, 1'b0));
    rd.expect_timeout = 1;
    env.issue(rd);
    while (env.phy.die[1].t_confirm <= t0 && env.cyc < t0 + 20000) @(negedge env.vif.clk);
    t_cf = env.phy.die[1].t_confirm;
    if (t_cf <= t0) env.err("the read on die 1 was never confirmed");
  endtask

  // Wait for the TIMEOUT of rd and the RESET_DONE that follows (n_rst RESET_DONE before).
  task automatic wait_reset(idn_chan_op_rec rd, int unsigned n_rst, longint tmo);
    longint t0 = env.cyc;
    while (rd.n_to == 0 && env.cyc < t0 + 4 * tmo + 100000) @(negedge env.vif.clk);
    if (rd.n_to == 0) env.err("no TIMEOUT event for the read");
    while (env.n_rst_done == n_rst && env.cyc < t0 + 4 * tmo + 200000) @(negedge env.vif.clk);
    if (env.n_rst_done != n_rst + 1) env.err("no RESET_DONE after the timeout");
    // The timed-out read landed nothing: its slot goes back to the pool (the scheduler would
    // issue the read again on it).
    foreach (rd.slots[k]) begin
      env.bufm.allowed.delete(int'(rd.slots[k]));
      env.read_owner.delete(int'(rd.slots[k]));
      env.pool.push_back(rd.slots[k]);
    end
  endtask

  // Every slot of a flushed program freed by RESET_DONE; no OP_DONE, at most n_dd DATA_DONE.
  function void check_flushed(idn_chan_op_rec pr, int unsigned n_dd, string what);
    foreach (pr.slots[k])
    if (env.prog_owner.exists(int'(pr.slots[k])))
      env.err($sformatf("%s %s: slot %0d not freed at RESET_DONE", what, pr.str(), pr.slots[k]));
    if (pr.n_od != 0 || pr.n_dd != n_dd)
      env.err($sformatf(
              "%s %s: %0d OP_DONE, %0d DATA_DONE after being flushed (%0d expected)",
              what,
              pr.str(),
              pr.n_od,
              pr.n_dd,
              n_dd
              ));
    env.give_up(pr);
  endfunction

  virtual task body();
    idn_chan_op_rec rd, p1, p2, pr;
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    longint tmo = 3000;
    longint t_cf, delta;
    int unsigned din0, hits;
    ctl.tmo[IDN_TMO_READ] = IDN_TMR_W'(tmo);
    apply();
    env.max_out = 2;

    // (a) A program in the pending register behind a cache program.
    env.phy.die[0].t_cbsy = 64'd1_000_000_000;
    p1 = mk_prog(0, 2'b01, 20, 0, smask_of(2'b01, 1'b0), t);
    p1.op.cache = 1;
    p2 = mk_prog(0, 2'b11, 20, 1, smask_of(2'b11, 1'b0), t);
    env.issue(p1);
    env.issue(p2);
    while ((p1.n_dd == 0 || !p2.accepted) && env.cyc < 200000) @(negedge env.vif.clk);
    if (p1.n_dd == 0 || !p2.accepted) begin
      env.err("the cache program's data input did not end or its follower was not accepted");
      return;
    end
    hang_read(rd, t_cf);
    wait_reset(rd, 0, tmo);
    $display("IDN-MEASURE chan_reset_pend: (a) TIMEOUT at %0d, RESET_DONE at %0d", rd.t_done,
             env.t_rst_done);
    check_flushed(p1, 1, "(a) cache program");
    check_flushed(p2, 0, "(a) pending program");
    env.phy.die[0].t_cbsy = 20;
    env.wait_idle();

    // (b) A program accepted whose start job is not granted before the reset. The first
    // round measures the cycles from the read's confirm to its TIMEOUT event.
    hang_read(rd, t_cf);
    wait_reset(rd, env.n_rst_done, tmo);
    delta = rd.t_done - t_cf;
    env.wait_idle();
    hits = 0;
    for (int j = 1; j <= TRIES && hits == 0; j++) begin
      int unsigned nr = env.n_rst_done;
      hang_read(rd, t_cf);
      while (env.cyc < t_cf + delta - j) @(negedge env.vif.clk);
      din0 = env.phy.die[0].n_din_prog;
      pr   = mk_prog(0, 2'b11, 21, j, smask_of(2'b11, 1'b0), t);
      env.issue(pr);
      wait_reset(rd, nr, tmo);
      // Accepted before the TIMEOUT (no operation is accepted from then to RESET_DONE): flushed,
      // before or after its data input.
      if (pr.accepted && pr.t_acc <= rd.t_done) begin
        if (env.phy.die[0].n_din_prog == din0) begin
          hits++;
          $display("IDN-MEASURE chan_reset_pend: (b) program issued %0d cycles before %s", j,
                   "the TIMEOUT event flushed before its start job");
          check_flushed(pr, 0, "(b) program waiting for its start job");
        end else begin
          check_flushed(pr, pr.n_dd, "(b) program flushed after its data input");
        end
      end
      env.wait_idle();
    end
    if (hits == 0)
      env.err($sformatf("no program was flushed waiting for its start job in %0d tries", TRIES));

    // (c) With three or more dies: a program on die 3 (or 2) waits for the bus behind die 2's
    // (or 0's) two-plane data input when die 1's read times out in the middle of it.
    if (ND > 2) begin
      int unsigned dl = 2, dw = (ND > 3) ? 3 : 0;
      longint din = longint'(2 * SPP * idn_area_bytes(CFG, t) / CFG.PHY_BEATS);
      longint tmo_c = 3 * din;
      int unsigned nr = env.n_rst_done, din_w = env.phy.die[dw].n_din_prog;
      int unsigned din_l = env.phy.die[dl].n_din_prog;
      idn_chan_op_rec pl, pw;
      ctl.tmo[IDN_TMO_READ] = IDN_TMR_W'(tmo_c);
      apply();
      hang_read(rd, t_cf);
      while (env.cyc < t_cf + tmo_c - din / 2) @(negedge env.vif.clk);
      pl = mk_prog(dl, 2'b11, 22, 0, smask_of(2'b11, 1'b0), t);
      env.issue(pl);
      while (env.phy.die[dl].n_din_prog == din_l && env.cyc < t_cf + 2 * tmo_c)
      @(negedge env.vif.clk);
      pw = mk_prog(dw, 2'b11, 23, 0, smask_of(2'b11, 1'b0), t);
      env.issue(pw);
      wait_reset(rd, nr, tmo_c);
      $display("IDN-MEASURE chan_reset_pend: (c) program on die %0d accepted at %0d, %s %0d", dw,
               pw.t_acc, "TIMEOUT at", rd.t_done);
      if (!pw.accepted || pw.t_acc > rd.t_done || env.phy.die[dw].n_din_prog != din_w)
        env.err("(c) the program was not flushed while waiting for the bus");
      check_flushed(pl, pl.n_dd, "(c) program in its data input");
      check_flushed(pw, 0, "(c) program waiting for the bus");
      env.wait_idle();
    end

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

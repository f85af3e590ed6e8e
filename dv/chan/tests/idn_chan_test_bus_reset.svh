// chan_bus_reset: a channel reset requested while a data output is paused. Die 0 reads a
// two-plane page. With three dies or more: die 2's read never ends (the die hangs) and
// times out while die 0's output is paused for die 1's two-plane read start, which holds the
// bus in the wait after its 32h (die 1's t_dbsy is long); the TIMEOUT event must come
// while CE# of die 1 is low. With two dies (boot): die 1's inserted read hangs and times
// out during die 0's resumed output. Then: die 0's read completes whole and right (its
// output ran, so its DATA_DONE and every decode job come before the reset flush), every
// die receives one reset command, RESET_DONE follows, the flushed read of die 1 gets no
// events, and reads on every die work.
class idn_chan_test_bus_reset extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec ra, rb, rh;
    int unsigned n0[ND];
    longint t0;
    bit three = (ND >= 3);
    int hd = three ? 2 : 1;  // die that times out
    bit paused_at_tmo;
    if (ND < 2) begin
      env.err("two dies needed");
      return;
    end
    env.max_out = 2;
    // Die 0's tR short against the read timeout, which every read of the channel uses.
    env.phy.die[0].t_r = 200;
    ctl.tim[IDN_TIM_POLL_R] = 150;
    ctl.tmo[IDN_TMO_READ] = three ? 2500 : 800;
    apply();
    foreach (n0[d]) n0[d] = env.phy.die[d].n_reset;
    for (int d = 0; d < ND; d++) for (int p = 0; p < 2; p++) fill_page(d, 70, p, 4);
    env.phy.die[hd].hang_read = 1;
    ra = mk_read(0, 2'b11, 70, 4, smask_of(2'b11, 1'b0));
    if (three) begin
      env.phy.die[1].t_dbsy = 3000;
      rh = mk_read(hd, 2'b01, 70, 4, smask_of(2'b01, 1'b0));
      rh.expect_timeout = 1;
      env.issue(rh);
      rb = mk_read(1, 2'b11, 70, 4, smask_of(2'b11, 1'b0));
    end else begin
      rb = mk_read(1, 2'b01, 70, 4, smask_of(2'b01, 1'b0));
      rb.expect_timeout = 1;
      rh = rb;
    end
    env.issue(ra);
    env.phy.die[0].n_dout_data = 0;
    t0 = env.cyc;
    while (env.phy.die[0].n_dout_data == 0 && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    env.issue(rb);
    t0 = env.cyc;
    while (rh.n_to == 0 && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    paused_at_tmo = env.phy.ce_low[1];
    if (rh.n_to == 0) begin
      env.err("no TIMEOUT event");
      return;
    end
    if (three && !paused_at_tmo)
      env.err("the timeout did not come while die 0's output was paused for die 1");
    if (!three && env.phy.die[0].n_dout_data == 0)
      env.err("the timeout came before die 0's output");
    t0 = env.cyc;
    while (env.n_rst_done == 0 && env.cyc - t0 < 200000) @(negedge env.vif.clk);
    if (env.n_rst_done != 1) env.err($sformatf("%0d RESET_DONE events", env.n_rst_done));
    for (int d = 0; d < ND; d++)
      if (env.phy.die[d].n_reset != n0[d] + 1)
        env.err($sformatf("die %0d: %0d reset commands", d, env.phy.die[d].n_reset - n0[d]));
    // Die 0's read ran its output: DATA_DONE and every decode job before the flush.
    t0 = env.cyc;
    while (!ra.done && env.cyc - t0 < 20000) @(negedge env.vif.clk);
    if (!ra.done || ra.n_dd != 1 || ra.n_jobs != ra.nsect || ra.n_drop != 0)
      env.err($sformatf(
              "die 0's read: done %0d, DATA_DONE %0d, jobs %0d of %0d (%0d dropped)",
              ra.done,
              ra.n_dd,
              ra.n_jobs,
              ra.nsect,
              ra.n_drop
              ));
    // Die 1's read was flushed by the reset (with three dies): no event, no decode job.
    if (three) begin
      if (rb.n_dd != 0 || rb.n_jobs != 0)
        env.err($sformatf("die 1's flushed read: DATA_DONE %0d, jobs %0d", rb.n_dd, rb.n_jobs));
      env.give_up(rb);
    end
    env.phy.die[hd].hang_read = 0;
    ctl.tmo[IDN_TMO_READ] = 400000;
    apply();
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 71, 1, 5);
      env.issue(mk_read(d, 2'b10, 71, 5, smask_of(2'b10, 1'b1)));
    end
    env.wait_idle();
  endtask
endclass

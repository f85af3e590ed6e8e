// chan_bus_insert: read starts of other dies run between the sectors of a die's data output.
// Die 0 reads a whole page (one plane, then two planes); once its data output has begun,
// every other die is given a read (random sectors). The PHY model's bus log must show each
// other die's read start (00h .. 30h) between two data-out bursts of die 0, the second
// burst after a column change (05h-E0h for one plane, 06h-E0h for two), so that at most one
// start runs per sector boundary. The scoreboard checks every byte of every read (slot
// contents and decode jobs). Then the same with die 1 outputting and die 0 starting.
class idn_chan_test_bus_insert extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  task one(int a, logic [1:0] pm, int unsigned blk);
    idn_chan_op_rec ra;
    idn_chan_op_rec rb[ND];
    longint t0;
    logic [7:0] cc = ctl.opt[(pm==2'b11)?IDN_OPT_CHG_COL_EN : IDN_OPT_CHG_COL_1].code;
    for (int d = 0; d < ND; d++) for (int p = 0; p < 2; p++) fill_page(d, blk, p, 1);
    env.phy.blog.delete();
    ra = mk_read(a, pm, blk, 1, smask_of(pm, 1'b0));
    env.issue(ra);
    env.phy.die[a].n_dout_data = 0;
    t0 = env.cyc;
    while (env.phy.die[a].n_dout_data == 0 && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    if (env.phy.die[a].n_dout_data == 0) env.err($sformatf("die %0d: no data output", a));
    for (int d = 0; d < ND; d++) begin
      logic [1:0] pb;
      if (d == a) continue;
      pb = 2'($urandom_range(3, 1));
      rb[d] = mk_read(d, pb, blk, 1, smask_of(pb, 1'b1));
      env.issue(rb[d]);
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      if (d == a) continue;
      if (insert_seen(a, d, cc) < 0)
        env.err($sformatf(
                "%s planes %b: no read start of die %0d between two data-out bursts of die %0d",
                ra.str(),
                pm,
                d,
                a
                ));
      if (rb[d].t_dd < ra.t_dd)
        env.err($sformatf("die %0d: data before the output it was inserted into", d));
    end
  endtask

  virtual task body();
    if (ND < 2) begin
      env.err("two dies needed");
      return;
    end
    env.max_out = 2;
    env.phy.log_en = 1;
    one(0, 2'b01, 40);
    one(0, 2'b11, 41);
    one(1, 2'b10, 42);
    one(1, 2'b11, 43);
    env.phy.log_en = 0;
  endtask
endclass

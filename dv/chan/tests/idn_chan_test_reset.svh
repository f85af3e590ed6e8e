// chan_reset: the reset operation on every die: the die receives the reset command, the
// operation completes with OP_DONE after the die is ready again, and a read works after it.
class idn_chan_test_reset extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    int unsigned n0[ND];
    foreach (n0[d]) n0[d] = env.phy.die[d].n_reset;
    for (int d = 0; d < ND; d++) env.issue(mk(IDN_NOP_RESET, d));
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      if (env.phy.die[d].n_reset != n0[d] + 1)
        env.err($sformatf("die %0d received %0d reset commands", d, env.phy.die[d].n_reset - n0[d]
                ));
      fill_page(d, 1, 0, 1);
      env.issue(mk_read(d, 2'b01, 1, 1, smask_of(2'b01, 1'b1)));
    end
    env.wait_idle();
  endtask
endclass

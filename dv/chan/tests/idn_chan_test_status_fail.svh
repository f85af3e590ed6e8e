// chan_status_fail: injected status failures: a two-plane program failing on plane 1, a
// single-plane program failing on plane 0, a two-plane erase failing on plane 0. Each
// completes with OP_DONE, FAIL in the status byte and the failing planes in fail_planes; a
// passing plane of the same operation is written (or erased) as usual.
class idn_chan_test_status_fail extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec r;
    for (int d = 0; d < ND; d++) begin
      env.phy.die[d].fail_prog[1] = 1;
      r = mk_prog(d, 2'b11, 30, 2, smask_of(2'b11, 1'b0), CFG.T_MIN);
      r.exp_fail = 2'b10;
      env.issue(r);
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      env.phy.die[d].fail_prog[0] = 1;
      r = mk_prog(d, 2'b01, 31, 2, smask_of(2'b01, 1'b0), CFG.T_MIN);
      r.exp_fail = 2'b01;
      env.issue(r);
      fill_page(d, 32, 0, 4);
      fill_page(d, 32, 1, 4);
      env.phy.die[d].fail_erase[0] = 1;
      r = mk(IDN_NOP_ERASE, d, 2'b11, 32);
      r.exp_fail = 2'b01;
      env.issue(r);
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++)
      if (env.phy.die[d].page_erased(32, 0, 4)) env.err("failed erase plane erased");
  endtask
endclass

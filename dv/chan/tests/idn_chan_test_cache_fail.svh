// chan_cache_fail: cache program chains of five pages on every die (single-plane chains on
// plane 0, plane 1, and two-plane chains), with a program failure injected by the die model
// into one page in the middle of each chain (page 1, 2 or 3; on one plane of a two-plane
// chain). The failed program, and only it, must complete with FAIL in its status and the
// failed plane in fail_planes: the expected fail planes come from the injection (every
// other program of the chain expects none). The failed page is not checked for data; every
// other page is. With the status definition of the die model (FAILC the previous page once
// RDY is set, FAIL valid only with ARDY set and read as 1 before), a design that took a
// page's result from FAIL while ARDY is clear would report passing pages as failed, and one
// that ignored FAILC would report the failed one as passed.
class idn_chan_test_cache_fail extends idn_chan_test;
  localparam int unsigned CHAIN = 5;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    fast_dies(600, 3000, 3000);
    apply();
    env.max_out = 2;
    for (int round = 0; round < 3; round++) begin
      for (int d = 0; d < ND; d++) begin
        int unsigned blk = 100 + round * ND + d;
        int unsigned bad = 1 + (d + round) % 3;
        logic [1:0] pm = (round == 2) ? 2'b11 : (2'b01 << round);
        int unsigned fpl = (pm == 2'b11) ? (d % 2) : round;
        env.phy.die[d].fail_prog_at[idn_nand_die::key(blk, fpl, bad)] = 1'b1;
        for (int n = 0; n < CHAIN; n++) begin
          idn_chan_op_rec r = mk_prog(d, pm, blk, n, smask_of(pm, 1'b1), CFG.T_MIN);
          r.op.cache = (n + 1 < CHAIN);
          if (n == bad) r.exp_fail = 2'b01 << fpl;
          env.issue(r);
        end
      end
      env.wait_idle();
    end
    foreach (env.phy.die[d])
      if (env.phy.die[d].fail_prog_at.size() != 0)
        env.err($sformatf(
                "die %0d: %0d injected failures not reached", d, env.phy.die[d].fail_prog_at.size()
                ));
  endtask
endclass

// chan_features: set features with random addresses and parameter bytes on every die, then
// get features of the same addresses: the die stores P1..P4 (P1 in bits [7:0]) and the get
// returns them in the event result.
class idn_chan_test_features extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    logic [ 7:0] fa[ND];
    logic [31:0] fv[ND];
    for (int d = 0; d < ND; d++) begin
      idn_chan_op_rec r = mk(IDN_NOP_SET_FEAT, d);
      fa[d] = 8'($urandom_range(255, 1));
      fv[d] = $urandom;
      r.op.feat_addr = fa[d];
      r.op.feat_data = fv[d];
      env.issue(r);
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      idn_chan_op_rec r = mk(IDN_NOP_GET_FEAT, d);
      if (env.phy.die[d].feature(fa[d]) != fv[d])
        env.err($sformatf(
                "die %0d feature %02X holds %08X, %08X set",
                d,
                fa[d],
                env.phy.die[d].feature(
                    fa[d]
                ),
                fv[d]
                ));
      r.op.feat_addr = fa[d];
      r.chk_result   = 1;
      r.exp_result   = fv[d];
      env.issue(r);
    end
    env.wait_idle();
  endtask
endclass

// chan_prog: single-plane programs of whole pages on every die with random t; the die's
// page must hold the scrambled slot bytes of each sector at column i * A(t). Every program
// slot must be freed once, with the program flag. Each page is then read back.
class idn_chan_test_prog extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec w[$];
    for (int n = 0; n < 2 * ND; n++) begin
      int unsigned d = n % ND;
      int unsigned pl = $urandom_range(1);
      int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      idn_chan_op_rec r = mk_prog(d, 2'b01 << pl, 10 + n, n, smask_of(2'b01 << pl, 1'b0), t);
      w.push_back(r);
      env.issue(r);
    end
    env.wait_idle();
    foreach (w[i])
      env.issue(mk_read(
                w[i].op.ldie,
                w[i].op.plane_mask,
                w[i].op.block,
                w[i].op.page,
                w[i].op.sect_mask,
                w[i].op.t
                ));
    env.wait_idle();
  endtask
endclass

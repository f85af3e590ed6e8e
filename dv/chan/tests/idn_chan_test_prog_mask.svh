// chan_prog_mask: programs (one or two planes) with random sector masks and random t, then a
// read-back of the same sectors: the selected sectors of the die's page hold the scrambled
// slot bytes at column i * A(t); unselected sectors are not checked (the specification
// does not say what a program writes there).
class idn_chan_test_prog_mask extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec w[$];
    for (int n = 0; n < 6 * ND; n++) begin
      int unsigned d = n % ND;
      logic [1:0] pm = 2'(n % 3 + 1);
      int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
      idn_chan_op_rec r = mk_prog(d, pm, 50 + n, n, smask_of(pm, 1'b1), t);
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

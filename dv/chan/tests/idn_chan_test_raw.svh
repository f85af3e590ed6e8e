// chan_raw: raw reads and raw programs (no scrambler): a raw read puts the die's area bytes
// of each selected sector into its slot as they are; a raw program puts the slot bytes into
// the die as they are, at column i * A(t). A raw read may or may not queue decode jobs (the
// specification does not say); jobs that come are checked like any other.
class idn_chan_test_raw extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec w[$];
    for (int n = 0; n < 2 * ND; n++) begin
      int unsigned d = n % ND;
      logic [1:0] pm = 2'(n % 3 + 1);
      idn_chan_op_rec r;
      fill_page(d, 90, 0, n);
      fill_page(d, 90, 1, n);
      r = mk_read(d, pm, 90, n, smask_of(pm, 1'b1), $urandom_range(CFG.T_MAX, CFG.T_MIN));
      r.op.raw = 1'b1;
      env.issue(r);
    end
    env.wait_idle();
    for (int n = 0; n < ND; n++) begin
      idn_chan_op_rec r = mk_prog(n, 2'b11, 91, n, smask_of(2'b11, 1'b0), CFG.T_MIN);
      r.op.raw = 1'b1;
      w.push_back(r);
      env.issue(r);
    end
    env.wait_idle();
    foreach (w[i]) begin
      idn_chan_op_rec r = mk_read(
          w[i].op.ldie, 2'b11, 91, w[i].op.page, w[i].op.sect_mask, w[i].op.t
      );
      r.op.raw = 1'b1;
      env.issue(r);
    end
    env.wait_idle();
  endtask
endclass

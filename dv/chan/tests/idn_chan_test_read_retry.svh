// chan_read_retry: a read with injected bit errors that disappear at read level L, then a
// retry re-read of a subset of the sectors with retry table entry 5 = L: the channel sets the
// read-retry feature (RETRY_FADDR) to the entry before the re-read, so the re-read returns
// clean bytes and the die's read level is L afterwards.
class idn_chan_test_read_retry extends idn_chan_test;
  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    idn_chan_op_rec r;
    logic [31:0] lvl;
    int unsigned a = idn_area_bytes(CFG, CFG.T_MAX);
    lvl = 32'h0000_3C05;
    ctl.opt[IDN_OPT_RETRY_FADDR] = '{en: 1'b1, code: 8'h89};
    ctl.retry_tab[5] = lvl;
    apply();
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 12, 0, 6);
      for (int i = 0; i < SPP; i++)
      for (int e = 0; e < 6; e++)
      env.phy.die[d].inject_flip(12, 0, 6, i * a + $urandom_range(a - 1), $urandom_range(7), 1'b1,
                                 lvl);
      env.issue(mk_read(d, 2'b01, 12, 6, smask_of(2'b01, 1'b0)));
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      r = mk_read(d, 2'b01, 12, 6, smask_of(2'b01, 1'b1));
      r.op.retry = 1;
      r.op.retry_idx = 5;
      env.issue(r);
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++)
      if (env.phy.die[d].read_level() != lvl)
        env.err($sformatf(
                "die %0d read level %08X after the retry, %08X expected",
                d,
                env.phy.die[d].read_level(),
                lvl
                ));
  endtask
endclass

// chan_read_retry: a read with injected bit errors that disappear at read level L, then the
// retry sequence as the scheduler issues it: set features of the read-retry feature address
// (RETRY_FADDR) to retry table entry 5 = L, then a retry re-read (retry = 1) of a subset of
// the sectors, which the channel runs as a plain page read (no set features of its own), so
// the re-read returns clean bytes and the die's read level is L afterwards. A second retry
// re-read with the retry feature address disabled must not change the die's level: the die
// still holds L after it (the level is the scheduler's to set and restore, and the recovery
// engine only knows the levels that its set features operations wrote).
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
      r = mk(IDN_NOP_SET_FEAT, d);
      r.op.feat_addr = ctl.opt[IDN_OPT_RETRY_FADDR].code;
      r.op.feat_data = ctl.retry_tab[5];
      env.issue(r);
    end
    env.wait_idle();
    for (int d = 0; d < ND; d++) begin
      r = mk_read(d, 2'b01, 12, 6, smask_of(2'b01, 1'b1));
      r.op.retry = 1;
      r.op.retry_idx = 5;
      env.issue(r);
    end
    env.wait_idle();
    check_level(lvl, "after the retry");
    // The retry feature address disabled: a retry re-read with another table entry leaves
    // the die's feature as it is (no set features on the bus).
    ctl.opt[IDN_OPT_RETRY_FADDR].en = 1'b0;
    ctl.retry_tab[6] = 32'h0000_7F06;
    apply();
    for (int d = 0; d < ND; d++) begin
      r = mk_read(d, 2'b01, 12, 6, smask_of(2'b01, 1'b1));
      r.op.retry = 1;
      r.op.retry_idx = 6;
      env.issue(r);
    end
    env.wait_idle();
    ctl.opt[IDN_OPT_RETRY_FADDR].en = 1'b1;
    apply();
    check_level(lvl, "after a retry re-read with the retry feature address disabled");
  endtask

  function void check_level(logic [31:0] lvl, string when);
    for (int d = 0; d < ND; d++)
    if (env.phy.die[d].read_level() != lvl)
      env.err($sformatf(
              "die %0d read level %08X %s, %08X expected", d, env.phy.die[d].read_level(), when, lvl
              ));
  endfunction
endclass

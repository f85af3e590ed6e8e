// idn_test_cb_feat_tmo: a timeout of a copyback's set features in its read retry sequence
// (copyback chapter, Read, retries and data-ready; recovery engine chapter: a TIMEOUT ends
// the attempt and the retry sequence, the channel reset restores the default level). The
// source page has a t+1 sector that the read level of retry entry 3 clears; the copyback
// retries from entry 2 (three attempts). The die's first set features after the first
// attempt never ends (die model hang_feat), the set features timeout (TMO_OTHER) expires:
// the copyback completes TIMEOUT with no program command to the destination, CH_RESET on
// the error interrupt, ERR_LOG names the die timeout of the source die and the tag, every
// buffer slot free. Then the same copyback again, with retry and no fault: OK after two
// retries, its destination read back; and a read of the source die's other page, OK.
// Source and destination on two channels (+mode=same: on one channel, so that the reset
// also covers the destination).
class idn_test_cb_feat_tmo extends idn_test_cb_base;
  localparam int unsigned BLK = 330;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(8_000_000);
  endfunction

  task set_tmo(idn_tmo_e k, int unsigned v);
    env.regs.write(idn_reg_model::TMO0 + 16'(4 * k), v);
  endtask

  task body();
    string mode;
    int unsigned t = t_lo;
    int unsigned s = (SPP > 1) ? 1 : 0;
    int unsigned dd;
    logic [31:0] level, l0, l1;
    idn_cmd cb, r;
    longint t0;
    int unsigned n_feat;
    if (!$value$plusargs("mode=%s", mode)) mode = "cross";
    dd = (mode == "same" || NUM_CH < 2) ? ((DPC > 1) ? 1 : 0) : DPC;
    fast_nand();
    retry_setup();
    env.sb.expect_err_irq = 1000;  // CH_RESET after the timeout
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    set_tmo(IDN_TMO_OTHER, 6000);
    env.sync_ctl();
    level = env.regs.get(idn_reg_model::RETRY0 + 16'(4 * 3));
    prog_page(0, 2'b01, BLK, 0, t);
    prog_page(0, 2'b01, BLK, 1, t);
    env.refm.inject_errors(0, 0, BLK, 0, s, t + 1, t, 0, 1, level);
    // The copyback whose first retry set features hangs.
    t0 = env.evif.ccyc;
    env.fw.err_irq_seen = 0;
    env.refm.die[0].hang_feat = 1;
    cb = mk_cb(0, 2'b01, BLK, 0, '0, t, dd, BLK + 1, 0, t);
    cb.retry_ctl = 8'h83;  // enabled, three attempts
    cb.retry_first = 8'h02;
    env.fw.submit(cb, 0);
    env.refm.cb_cancel(cb, IDN_ST_TIMEOUT);
    wait_done(cb);
    req_status(cb, IDN_ST_TIMEOUT, "copyback whose retry set features times out");
    n_feat = 0;
    foreach (env.refm.die[0].feat_log[j]) if (env.refm.die[0].feat_log[j].cyc >= t0) n_feat++;
    if (n_feat == 0)
      idn_env_log::err("test", $sformatf("%s: no set features reached the die", cb.str()));
    chk_no_prog_cmd(dd, t0, "copyback whose set features timed out");
    env.wait_core(2000);
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", "no error interrupt with CH_RESET");
    env.regs.read(idn_reg_model::ERR_LOG0, l0);
    env.regs.read(idn_reg_model::ERR_LOG1, l1);
    if (l1[7:0] != 8'd4 || l1[15:8] != 8'd0)
      idn_env_log::err("test", $sformatf("ERR_LOG1 %08h, die timeout of die 0 expected", l1));
    if (l0[7:0] != 8'(cb.tag))
      idn_env_log::err("test", $sformatf("ERR_LOG0 %08h, tag %0d expected", l0, cb.tag));
    chk_free("after the set features timeout");
    // The same copyback without the fault: OK after two retries; the die works.
    cb = mk_cb(0, 2'b01, BLK, 0, '0, t, dd, BLK + 1, 1, t);
    cb.retry_ctl = 8'h83;
    cb.retry_first = 8'h02;
    cb_and_read(cb, 1);
    req_status(cb, IDN_ST_OK, "the copyback again, no fault");
    if (cb.exp_retries != 2)
      idn_env_log::err("test", $sformatf(
                       "%s: %0d retries predicted, 2 expected", cb.str(), cb.exp_retries));
    r = mk(IDN_OPC_READ, 0, 2'b01, BLK, 1, '0, t);
    do_cmd(r, 2);
    req_status(r, IDN_ST_OK, "read of the source die after the reset");
    chk_free("at the end");
  endtask
endclass

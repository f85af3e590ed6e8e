// idn_test_abort_mid: abort by tag in the middle of a read's data out, at three points:
// while the channel streams the page out of the die (the die has returned part of the page),
// while the codec holds the command's sectors (the last decode job accepted, host writes
// held back) and while the DMA writes the command's data to host memory (first data write
// seen, write channel slowed). The read covers both planes with t errors in every sector.
// Each case ends in one ABORTED completion, no host write of that command after its
// completion (scoreboard), every buffer slot free again (free-count probe), and a read of
// the same page on that die afterwards completes with the right data.
class idn_test_abort_mid extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.lat_min = 20;
    env.cfg.lat_max = 60;
  endfunction

  task chk_free(string when);
    env.wait_core(500);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  function void expect_aborted(idn_cmd c);
    c.exp_status  = IDN_ST_ABORTED;
    c.chk_result  = 0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
  endfunction

  task one(int unsigned pt, int unsigned die, int unsigned blk);
    idn_nand_pkg::idn_nand_die d = env.refm.die[die];
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    int unsigned t = CFG.T_MAX;
    int unsigned dout0;
    int unsigned nsect;
    longint t0;
    bit fired = 0;
    idn_cmd p, r;
    p = mk(IDN_OPC_PROGRAM, die, planes, blk, 0, '0, t);
    do_cmd(p, 0);
    for (int b = 0; b < 32; b++)
      if (p.sect_mask[b])
        env.refm.inject_errors(die, b / IDN_SPP_MAX, blk, 0, b % IDN_SPP_MAX, t, t);
    nsect = p.nsect();
    // Slow host writes for the codec and DMA points.
    env.cfg.aw_ready_pct = (pt == 1) ? 100 : 15;
    env.cfg.w_ready_pct = (pt == 1) ? 100 : 15;
    r = mk(IDN_OPC_READ, die, planes, blk, 0, '0, t);
    dout0 = d.n_dout_data;
    env.fw.submit(r, 1);
    expect_aborted(r);
    t0 = env.evif.ccyc;
    while (!fired && !r.done) begin
      @(negedge env.evif.clk_core);
      case (pt)
        1: fired = (d.n_dout_data - dout0) >= 64;
        2: fired = idn_unit_probe::n_djob(r.tag, r.submit_cyc) >= nsect;
        default: fired = (r.data_writes != 0 || r.data_b_last >= 0);
      endcase
      if (env.evif.ccyc - t0 > 400000) break;
    end
    if (!fired) begin
      idn_env_log::err("test", $sformatf("abort point %0d never reached for %s", pt, r.str()));
      return;
    end
    env.cov.sample_abort(pt);
    env.fw.abort(r.tag);
    idn_env_log::info("test", $sformatf(
                      "abort point %0d: %0d of the page's bytes out, %0d decode jobs, %0d results",
                      pt,
                      d.n_dout_data - dout0,
                      idn_unit_probe::n_djob(
                          r.tag, r.submit_cyc
                      ),
                      nres(
                          r
                      )
                      ));
    wait_done(r);
    env.cfg.aw_ready_pct = 100;
    env.cfg.w_ready_pct  = 100;
    env.wait_core(3000);  // a late write of the aborted command would show here
    chk_free($sformatf("after abort point %0d", pt));
    r = mk(IDN_OPC_READ, die, planes, blk, 0, '0, t);
    do_cmd(r, 1);
  endtask

  function int unsigned nres(idn_cmd c);
    idn_unit_probe::sres_t q[$];
    idn_unit_probe::results(c.tag, c.submit_cyc, env.evif.ccyc, q);
    return q.size();
  endfunction

  task body();
    fast_nand();
    one(1, 0, 70);
    one(2, NUM_DIES - 1, 71);
    one(3, 0, 72);
  endtask
endclass

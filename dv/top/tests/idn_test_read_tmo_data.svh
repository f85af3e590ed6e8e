// idn_test_read_tmo_data: a read whose die times out while other reads of the channel are
// in data output and in the codec. Die 0 gets a read that never becomes ready; every other
// die of channel 0 gets three one-plane reads of whole pages with t errors per sector (the
// codec takes long on each), submitted with it and queued behind an erase of their die so
// that they run as a cache read chain. A calibration round with a long read
// timeout measures the read's confirm (30h, command log) and the other reads' DATA_DONE
// events; later rounds set the timeout so that it expires during a data output (the expiry
// is checked between bus jobs: the running data output finishes, its DATA_DONE follows the
// TIMEOUT). A round reaches the case when, at the TIMEOUT event, a read of the channel
// had landed sectors whose results were still to come (in the codec), a read's DATA_DONE
// came between TIMEOUT and RESET_DONE (in data output), and a read taken by the channel
// before the TIMEOUT without DATA_DONE was taken again after RESET_DONE (re-issued); one
// such round is required. Every round: the timed-out read completes TIMEOUT, every other
// read completes OK with its data (model), CH_RESET on the error interrupt, no read taken
// again after its data output, and every buffer slot is free again (free-count probe).
class idn_test_read_tmo_data extends idn_test_base;
  localparam logic [7:0] OP_READ2 = 8'h30;
  localparam logic [7:0] OP_ERASE2 = 8'hD0;
  localparam int unsigned NRD = 3;  // reads per other die
  localparam int unsigned BLK = 90;
  int unsigned t;
  int unsigned n_hit, n_reissued;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;  // the same fetch and delivery delays every round
    env.cfg.fixed_lat_cyc = 40;
    env.set_watchdog(3_000_000);
  endfunction

  task set_tmo(idn_tmo_e k, int unsigned v);
    env.regs.write(idn_reg_model::TMO0 + 16'(4 * k), v);
  endtask

  task chk_free(string when);
    env.wait_core(300);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  // Wait for command op on die d after cycle from (command log).
  task wait_op(int unsigned d, logic [7:0] op, longint from);
    idn_nand_pkg::idn_nand_die x = env.refm.die[d];
    longint lim = env.evif.ccyc + 100_000;
    bit seen = 0;
    while (!seen) begin
      @(negedge env.evif.clk_core);
      foreach (x.cmd_log[j]) if (x.cmd_log[j].cyc > from && x.cmd_log[j].op == op) seen = 1;
      if (env.evif.ccyc > lim) begin
        idn_env_log::err("test", $sformatf("die %0d: no command %02h", d, op));
        env.finish();
      end
    end
  endtask

  // One round with read timeout tmo; dd[]: DATA_DONE cycles of the other reads (in order).
  task round(int unsigned tmo, output longint t_rd, ref longint dd[$]);
    idn_nand_pkg::idn_nand_die x0 = env.refm.die[0];
    idn_cmd rh, r[$];
    longint t0, t_ev = -1, t_rs = -1;
    bit in_codec = 0, in_out = 0, reiss = 0;
    set_tmo(IDN_TMO_READ, tmo);
    env.sync_ctl();
    idn_unit_probe::chev.delete();
    idn_unit_probe::sres.delete();
    idn_unit_probe::djob.delete();
    env.fw.err_irq_seen = 0;
    t0 = env.evif.ccyc;
    // The other dies' reads queue behind an erase, so that they hold their slots when the
    // die becomes free and run as a cache read chain (a read's array time overlaps the
    // previous read's data output): at the expiry one read can be in data output and the
    // next in its busy phase.
    for (int d = 1; d < DPC; d++) begin
      idn_cmd e = mk(IDN_OPC_ERASE, d, 2'b01, BLK + 2, 0);
      env.fw.submit(e, 1);
      e.any_status = 1;  // ends long before the expiry; a reset that cut it would abort it
      e.alt_status = '{IDN_ST_OK, IDN_ST_RESET_ABORT};
    end
    for (int d = 1; d < DPC; d++) wait_op(d, OP_ERASE2, t0);
    x0.hang_read = 1;
    rh = mk(IDN_OPC_READ, 0, 2'b01, BLK, 0, '0, t);
    env.fw.submit(rh, 0);
    rh.exp_status  = IDN_ST_TIMEOUT;
    rh.chk_result  = 0;
    rh.chk_cbits   = 0;
    rh.chk_retries = 0;
    foreach (rh.exp_chk[j]) rh.exp_chk[j] = 0;
    for (int k = 0; k < NRD; k++)
      for (int d = 1; d < DPC; d++) begin
        idn_cmd c = mk(IDN_OPC_READ, d, 2'b01, BLK + 4 + k, 0, '0, t);
        env.fw.submit(c, 1 + (k % 3));
        r.push_back(c);
      end
    wait_done(rh);
    foreach (r[i]) wait_done(r[i]);
    env.fw.wait_idle();
    env.wait_core(2000);
    t_rd = -1;
    foreach (x0.cmd_log[j])
      if (x0.cmd_log[j].cyc > t0 && x0.cmd_log[j].op == OP_READ2 && t_rd < 0)
        t_rd = x0.cmd_log[j].cyc;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.ch != 0 || e.what != 1) continue;
      if (e.kind == IDN_EV_TIMEOUT && t_ev < 0) t_ev = e.cyc;
      if (e.kind == IDN_EV_RESET_DONE && t_rs < 0) t_rs = e.cyc;
    end
    dd.delete();
    foreach (r[i]) begin
      longint d_done = -1, tk0 = -1, tk_last = -1, j_first = -1, s_last = -1;
      int unsigned n_tk = 0, n_tk_after_dd = 0;
      foreach (idn_unit_probe::chev[j]) begin
        idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
        if (e.ch != 0 || e.ldie != r[i].die % DPC || e.tag0 != r[i].tag) continue;
        if (e.what == 1 && e.kind == IDN_EV_DATA_DONE && d_done < 0) d_done = e.cyc;
        if (e.what == 0 && e.kind == IDN_NOP_READ) begin
          if (tk0 < 0) tk0 = e.cyc;
          tk_last = e.cyc;
          n_tk++;
          if (d_done >= 0) n_tk_after_dd++;
        end
      end
      foreach (idn_unit_probe::djob[j])
      if (idn_unit_probe::djob[j].tag == r[i].tag && j_first < 0)
        j_first = idn_unit_probe::djob[j].cyc;
      foreach (idn_unit_probe::sres[j])
      if (idn_unit_probe::sres[j].tag == r[i].tag) s_last = idn_unit_probe::sres[j].cyc;
      dd.push_back(d_done);
      if (n_tk_after_dd != 0)
        idn_env_log::err("test", $sformatf("%s: taken again after its DATA_DONE", r[i].str()));
      if (t_ev >= 0) begin
        if (j_first >= 0 && j_first < t_ev && s_last > t_ev) in_codec = 1;
        if (d_done > t_ev && (t_rs < 0 || d_done < t_rs)) in_out = 1;
        if (tk0 >= 0 && tk0 < t_ev && (d_done < 0 || d_done > t_rs) && t_rs >= 0 && tk_last > t_rs)
        begin
          reiss = 1;
          n_reissued++;
        end
      end
      idn_env_log::dbg("test", $sformatf(
                       "%s: taken %0d (x%0d, last %0d), DATA_DONE %0d, first job %0d, %s %0d",
                       r[i].str(),
                       tk0,
                       n_tk,
                       tk_last,
                       d_done,
                       j_first,
                       "last result",
                       s_last
                       ));
    end
    if (t_ev < 0) idn_env_log::err("test", "no TIMEOUT event on channel 0");
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", "no error interrupt with CH_RESET");
    if (in_codec && in_out && reiss) n_hit++;
    idn_env_log::info("test", $sformatf(
                      "round tmo %0d: read confirm %0d, TIMEOUT %0d, RESET_DONE %0d: %s%s%s",
                      tmo,
                      t_rd,
                      t_ev,
                      t_rs,
                      in_codec ? "a read in the codec, " : "none in the codec, ",
                      in_out ? "a read in data output, " : "none in data output, ",
                      reiss ? "a read re-issued" : "none re-issued"
                      ));
    chk_free($sformatf("after the round with timeout %0d", tmo));
  endtask

  task body();
    longint t_rd, dd[$], cal[$], t_cal;
    int unsigned tmo;
    longint dout;
    idn_cmd p;
    t = CFG.T_MIN;
    env.sb.expect_err_irq = 1000;
    fast_nand(800, 2000, 4000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    env.sync_ctl();
    // Pages with t errors in every sector on the other dies of channel 0, one per block (reads
    // of one block run one after the other, never as a cache chain).
    for (int d = 1; d < DPC; d++)
      for (int k = 0; k < NRD; k++)
        env.fw.submit(mk(IDN_OPC_PROGRAM, d, 2'b01, BLK + 4 + k, 0, '0, t), d % 4);
    env.fw.wait_idle();
    for (int d = 1; d < DPC; d++)
      for (int k = 0; k < NRD; k++)
        for (int i = 0; i < SPP; i++) env.refm.inject_errors(d, 0, BLK + 4 + k, 0, i, t, t);
    dout = SPP * idn_area_bytes(CFG, t) / CFG.PHY_BEATS;
    // Calibration, then the expiry half a data output before a read's DATA_DONE: the second
    // read's, then the first's, then the second's at a quarter and three quarters.
    tmo  = 30000;
    round(tmo, t_rd, dd);
    cal   = dd;
    t_cal = t_rd;
    for (int k = 0; k < 4 && n_hit == 0; k++) begin
      int unsigned idx = (k == 1) ? 0 : ((cal.size() > 1) ? 1 : 0);
      longint f4 = (k == 2) ? 1 : (k == 3) ? 3 : 2;
      longint target;
      if (t_cal < 0 || cal.size() == 0 || cal[idx] < 0) begin
        idn_env_log::err("test", "calibration: read confirm or DATA_DONE not seen");
        break;
      end
      target = cal[idx] - t_cal - dout * f4 / 4;
      tmo = (target > 100) ? int'(target) : 100;
      round(tmo, t_rd, dd);
    end
    if (n_hit == 0)
      idn_env_log::err("test", {
                       "no round had a read in the codec, one in data output and one ",
                       "re-issued at the timeout"
                       });
    idn_env_log::info("test", $sformatf(
                      "%0d rounds reached the case, %0d reads re-issued", n_hit, n_reissued));
    // The channel serves programs and reads after the resets.
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, BLK + 1, 0, '0, t);
    do_cmd(p, 0);
    p = mk(IDN_OPC_READ, 0, 2'b01, BLK + 1, 0, '0, t);
    do_cmd(p, 0);
    chk_free("at the end");
  endtask
endclass

// idn_test_timeout: die timeouts and the channel reset (+mode=plain or +mode=susp).
// plain: a read whose die never becomes ready completes TIMEOUT; the error interrupt shows
// CH_RESET with ERR_LOG1 = die timeout of that die and ERR_LOG0 = its tag; a read queued on
// the other die of the channel is issued again after the reset and completes with its data;
// a program on that die in flight at the reset completes OK or RESET_ABORT. Then a program
// that never ends times out the same way, and both dies serve new reads and programs.
// susp: a read that suspends a program, with the program's die timeout landing around the
// suspend: the program never ends (hang), program suspend is enabled with its opcodes, a
// short minimum run time and the program timeout short. A calibration run measures the
// delay from the read's doorbell to the suspend operation and from the program's confirm to
// its timeout; then the read's doorbell is swept cycle by cycle around the point where both
// meet (the suspend is taken in the cycle the scheduler offers it to the channel).
// Whatever the order, the specification's outcome holds: the program completes
// TIMEOUT (or RESET_ABORT), the channel is reset, the read completes with its data (issued
// again when the reset cut it); when the timeout and the suspend fall in the same core cycle
// the timeout wins and no suspend command reaches the die after the timeout. Nothing hangs,
// and after every round all buffer slots are free again (buffer free-count probe).
class idn_test_timeout extends idn_test_base;
  localparam logic [7:0] OP_SUSP = 8'h61;
  localparam logic [7:0] OP_RES = 8'hD2;
  int unsigned n_same, n_rounds;
  int min_dist = 1 << 30;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;  // fixed AXI latency: the fetch delay is the same every round
    env.cfg.fixed_lat_cyc = 20;
    env.set_watchdog(6_000_000);
  endfunction

  // The command completes with one of the statuses and leaves its page unknown.
  function void expect_any(idn_cmd c, idn_status_e a, idn_status_e b);
    env.refm.expect_axi_err(c);
    c.exp_status = a;
    c.any_status = 1;
    c.alt_status = '{a, b};
  endfunction

  task chk_err_log(int unsigned die, int unsigned tag);
    logic [31:0] l0, l1;
    env.regs.read(idn_reg_model::ERR_LOG0, l0);
    env.regs.read(idn_reg_model::ERR_LOG1, l1);
    if (l1[7:0] != 8'd4 || l1[15:8] != 8'(die))
      idn_env_log::err("test", $sformatf("ERR_LOG1 %08h, die timeout of die %0d expected", l1, die
                       ));
    if (l0[7:0] != 8'(tag))
      idn_env_log::err("test", $sformatf("ERR_LOG0 %08h, tag %0d expected", l0, tag));
  endtask

  task chk_free(string when);
    env.wait_core(300);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  task set_tmo(idn_tmo_e k, int unsigned v);
    env.regs.write(idn_reg_model::TMO0 + 16'(4 * k), v);
  endtask

  task plain();
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    int unsigned d1 = (DPC > 1) ? 1 : 0;
    idn_cmd p, r, rh, q, ph;
    logic [1:0] planes = 2'b01;
    int unsigned t = CFG.T_MIN;
    // Data to read on die 1 later.
    p = mk(IDN_OPC_PROGRAM, d1, planes, 21, 0, '0, t);
    do_cmd(p, 1);
    set_tmo(IDN_TMO_READ, 20000);
    set_tmo(IDN_TMO_PROG, 40000);
    env.sync_ctl();
    // Die 0 read hangs; a program and a read of die 1 are in flight or queued.
    d0.hang_read = 1;
    rh = mk(IDN_OPC_READ, 0, planes, 22, 0, '0, t);
    env.fw.submit(rh, 0);
    rh.exp_status  = IDN_ST_TIMEOUT;
    rh.chk_result  = 0;
    rh.chk_cbits   = 0;
    rh.chk_retries = 0;
    foreach (rh.exp_chk[j]) rh.exp_chk[j] = 0;
    env.wait_core(12000);
    if (d1 != 0) begin
      q = mk(IDN_OPC_PROGRAM, d1, planes, 23, 0, '0, t);
      env.fw.submit(q, 2);
      expect_any(q, IDN_ST_OK, IDN_ST_RESET_ABORT);
    end
    r = mk(IDN_OPC_READ, d1, planes, 21, 0, '0, t);
    env.fw.submit(r, 1);
    wait_done(rh);
    wait_done(r);
    env.fw.wait_idle();
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", "read timeout: no error interrupt with CH_RESET");
    else env.cov.sample_event(idn_cov::EV_TMO_CH_RESET);
    chk_err_log(0, rh.tag);
    chk_free("after the read timeout");
    // A program that never ends.
    env.fw.err_irq_seen = 0;
    d0.hang_prog = 1;
    ph = mk(IDN_OPC_PROGRAM, 0, planes, 24, 0, '0, t);
    env.fw.submit(ph, 3);
    expect_any(ph, IDN_ST_TIMEOUT, IDN_ST_TIMEOUT);
    wait_done(ph);
    env.wait_core(2000);
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", "program timeout: no error interrupt with CH_RESET");
    chk_err_log(0, ph.tag);
    chk_free("after the program timeout");
    // Both dies work again.
    for (int d = 0; d < 2 && d < DPC; d++) begin
      p = mk(IDN_OPC_PROGRAM, d, planes, 25, 0, '0, t);
      do_cmd(p, d);
      env.refm.inject_errors(d, 0, 25, 0, 0, t, t);
      r = mk(IDN_OPC_READ, d, planes, 25, 0, '0, t);
      do_cmd(r, d);
    end
  endtask

  // One round: program that hangs on die 0, then after `delay` host cycles from its confirm
  // the doorbell of a read of another block of die 0. Returns the cycles measured.
  task round(int unsigned blk, longint delay, output longint t_conf, output longint t_db,
             output longint t_susp, output longint t_tmo);
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    idn_cmd ph, r;
    int unsigned t = CFG.T_MIN;
    int unsigned nlog0;
    idn_unit_probe::chev.delete();
    d0.hang_prog = 1;
    d0.cmd_log.delete();
    ph = mk(IDN_OPC_PROGRAM, 0, 2'b01, blk, 0, '0, t);
    env.fw.submit(ph, 0);
    expect_any(ph, IDN_ST_TIMEOUT, IDN_ST_RESET_ABORT);
    // Confirm of the program on the die.
    t_conf = -1;
    while (t_conf < 0) begin
      @(negedge env.evif.clk_host);
      foreach (d0.cmd_log[j]) if (d0.cmd_log[j].op == 8'h10) t_conf = d0.cmd_log[j].cyc;
    end
    r = mk(IDN_OPC_READ, 0, 2'b01, 2, 0, '0, t);  // block 2 page 0: programmed at the start
    env.fw.setup_buf(r);
    while (env.evif.ccyc < t_conf + delay) @(negedge env.evif.clk_host);
    t_db = env.evif.ccyc;
    env.fw.submit(r, 1);
    wait_done(ph);
    wait_done(r);
    env.fw.wait_idle();
    t_susp = -1;
    t_tmo  = -1;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.ch != 0 || e.ldie != 0) continue;
      // The suspend decision: the cycle the scheduler offers the operation to the channel.
      if (e.what == 3 && e.kind == IDN_NOP_SUSPEND && t_susp < 0) t_susp = e.cyc;
      if (e.what == 1 && e.kind == IDN_EV_TIMEOUT && t_tmo < 0) t_tmo = e.cyc;
    end
    if (t_tmo < 0) idn_env_log::err("test", "no TIMEOUT event of the program");
    // Timeout wins: after a same-cycle race no suspend command reaches the die later.
    if (t_susp >= 0 && t_susp < t_tmo) env.cov.sample_event(idn_cov::EV_TMO_SUSP_BEFORE);
    if (t_susp >= 0 && t_susp == t_tmo) begin
      env.cov.sample_event(idn_cov::EV_TMO_SUSP_SAME);
      n_same++;
      foreach (d0.cmd_log[j])
      if (d0.cmd_log[j].op == OP_SUSP && d0.cmd_log[j].cyc > t_tmo)
        idn_env_log::err("test", $sformatf(
                         "suspend command at %0d after the timeout at %0d of the same cycle",
                         d0.cmd_log[j].cyc,
                         t_tmo
                         ));
    end
    if (t_susp >= 0 && t_tmo >= 0) begin
      int dd = int'(t_susp - t_tmo);
      if (dd < 0) dd = -dd;
      if (dd < min_dist) min_dist = dd;
    end
    n_rounds++;
    idn_env_log::info("test", $sformatf(
                      "round blk %0d delay %0d: confirm %0d doorbell %0d suspend %0d timeout %0d",
                      blk,
                      delay,
                      t_conf,
                      t_db,
                      t_susp,
                      t_tmo
                      ));
    chk_free($sformatf("round %0d", n_rounds));
  endtask

  task susp();
    longint tc, td, ts, tt, l_susp, l_tmo, target;
    idn_cmd p, r;
    int unsigned t = CFG.T_MIN;
    int unsigned blk = 50;
    int unsigned sweep;
    if (!$value$plusargs("sweep=%d", sweep)) sweep = 6;
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_SUSPEND), {23'd0, 1'b1, OP_SUSP});
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RESUME), {23'd0, 1'b1, OP_RES});
    env.regs.write(idn_reg_model::CTRL, env.regs.get(idn_reg_model::CTRL
                   ) | 32'(1 << idn_reg_model::CTRL_SUSP_EN));
    env.regs.write(idn_reg_model::SUSP_CTRL, {4'd0, 4'd4, 24'd200});
    set_tmo(IDN_TMO_PROG, 6000);
    env.sync_ctl();
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 2, 0, '0, t);
    do_cmd(p, 1);
    // Calibration: read early (suspend long before the timeout).
    round(blk++, 1500, tc, td, ts, tt);
    if (ts < 0 || tt < 0) begin
      idn_env_log::err("test", "calibration round without a suspend or a timeout");
      return;
    end
    l_susp = ts - td;
    // The doorbell crosses from the host clock, so over the sweep the suspend moves by one or
    // two core cycles per round and can step over the timeout's cycle: the sweep is repeated
    // with the program timeout one cycle longer (another phase against the host clock), up to
    // four settings, until a round puts both into one cycle.
    for (int pass = 0; (pass < 4) && (n_same == 0); pass++) begin
      set_tmo(IDN_TMO_PROG, 6000 + pass);
      env.sync_ctl();
      // Timeout of a program that is not suspended.
      round(blk++, 20000, tc, td, ts, tt);
      l_tmo  = tt - tc;
      target = l_tmo - l_susp;
      idn_env_log::info(
          "test", $sformatf(
          "doorbell to suspend op %0d cycles, confirm to timeout %0d cycles", l_susp, l_tmo));
      for (int k = 0; k < int'(sweep); k++) begin
        longint dly = target - longint'(sweep / 2) + k;
        if (dly < 1) dly = 1;
        round(blk++, dly, tc, td, ts, tt);
      end
    end
    idn_env_log::info("test", $sformatf(
                      "%0d rounds, %0d with the suspend and the timeout in the same cycle, %s %0d",
                      n_rounds,
                      n_same,
                      "closest distance",
                      min_dist
                      ));
    if (n_same == 0)
      idn_env_log::err(
          "test", $sformatf(
          "the sweep never put the suspend and the timeout in one cycle (closest %0d)", min_dist));
    // The die serves the next commands.
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 3, 0, '0, t);
    do_cmd(p, 1);
    r = mk(IDN_OPC_READ, 0, 2'b01, 3, 0, '0, t);
    do_cmd(r, 1);
  endtask

  task body();
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "plain";
    env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout
    fast_nand(800, 2000, 4000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    env.sync_ctl();
    if (mode == "susp") susp();
    else plain();
    chk_free("at the end");
  endtask
endclass

// idn_test_prog_reset: a die timeout (channel reset) while another die of the channel takes
// a two-plane program's data input. Die A (channel 0, die 0) gets a read that never
// becomes ready; die B (channel 0, die 1) a two-plane program submitted with it, whose data
// input follows the read's command on the bus (reads first within a channel). A
// calibration round with a long read timeout measures, from the command logs, the read's
// confirm (30h) and the program's data input (first 80h to the final 10h); later rounds set
// the read timeout so that it expires in the middle of that data input (the expiry is
// checked between bus jobs: the channel lets the job finish, then resets). Per round:
// the read completes TIMEOUT; the program completes RESET_ABORT when it was interrupted
// (taken by the channel, no OP_DONE before the TIMEOUT event: scheduler chapter, channel
// reset), OK otherwise; CH_RESET on the error interrupt; every buffer slot is free again
// (free-count probe), including the program's slots of a plane whose data had not gone out.
// A round whose expiry fell inside the data input is required (else the test failed to
// reach its case). Afterwards a two-plane program and a read on both dies check.
class idn_test_prog_reset extends idn_test_base;
  localparam logic [7:0] OP_PROG1 = 8'h80;
  localparam logic [7:0] OP_PROG2 = 8'h10;
  localparam logic [7:0] OP_READ2 = 8'h30;
  int unsigned t;
  int unsigned da, db;
  int unsigned blk = 40;
  int unsigned n_hit;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;  // the same fetch delay every round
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

  function longint first_op(idn_nand_pkg::idn_nand_die x, logic [7:0] op, longint from);
    foreach (x.cmd_log[j])
    if (x.cmd_log[j].cyc > from && x.cmd_log[j].op == op) return x.cmd_log[j].cyc;
    return -1;
  endfunction

  function longint last_op(idn_nand_pkg::idn_nand_die x, logic [7:0] op, longint from, longint to);
    longint r = -1;
    foreach (x.cmd_log[j])
    if (x.cmd_log[j].cyc > from && x.cmd_log[j].cyc <= to && x.cmd_log[j].op == op)
      r = x.cmd_log[j].cyc;
    return r;
  endfunction

  // One round with read timeout tmo. Returns the read confirm, the data input window and
  // the TIMEOUT event cycle.
  task round(int unsigned tmo, output longint t_rd, output longint t_in0, output longint t_in1,
             output longint t_ev);
    idn_nand_pkg::idn_nand_die xa = env.refm.die[da];
    idn_nand_pkg::idn_nand_die xb = env.refm.die[db];
    idn_cmd p, rh;
    longint t_tk = -1, t_od = -1, t0;
    bit intr, hit;
    int unsigned pg = 0;
    idn_status_e st;
    set_tmo(IDN_TMO_READ, tmo);
    env.sync_ctl();
    idn_unit_probe::chev.delete();
    env.fw.err_irq_seen = 0;
    t0 = env.evif.ccyc;
    xa.hang_read = 1;
    p = mk(IDN_OPC_PROGRAM, db, 2'b11, blk, pg, '0, t);
    env.fw.submit(p, 1);
    env.refm.expect_axi_err(p);  // page content unknown until the outcome is known
    p.exp_status = IDN_ST_OK;
    p.any_status = 1;
    p.alt_status = '{IDN_ST_OK, IDN_ST_RESET_ABORT};
    rh = mk(IDN_OPC_READ, da, 2'b01, 2, 0, '0, t);
    env.fw.submit(rh, 0);
    rh.exp_status  = IDN_ST_TIMEOUT;
    rh.chk_result  = 0;
    rh.chk_cbits   = 0;
    rh.chk_retries = 0;
    foreach (rh.exp_chk[j]) rh.exp_chk[j] = 0;
    wait_done(rh);
    wait_done(p);
    env.fw.wait_idle();
    env.wait_core(2000);
    t_rd  = first_op(xa, OP_READ2, t0);
    t_in0 = first_op(xb, OP_PROG1, t0);
    t_in1 = (t_in0 < 0) ? -1 : first_op(xb, OP_PROG2, t_in0);
    t_ev  = -1;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.ch != db / DPC) continue;
      if (e.what == 1 && e.kind == IDN_EV_TIMEOUT && t_ev < 0) t_ev = e.cyc;
      if (e.what == 0 && e.kind == IDN_NOP_PROGRAM && e.ldie == db % DPC &&
          (e.tag0 == p.tag || e.tag1 == p.tag) && t_tk < 0)
        t_tk = e.cyc;
      if (e.what == 1 && e.kind == IDN_EV_OP_DONE && e.ldie == db % DPC &&
          (e.tag0 == p.tag || e.tag1 == p.tag) && t_od < 0)
        t_od = e.cyc;
    end
    st   = idn_status_e'(p.cpl[1]);
    intr = t_tk >= 0 && t_ev >= 0 && t_tk < t_ev && (t_od < 0 || t_od > t_ev);
    hit  = t_rd >= 0 && t_in0 >= 0 && t_in1 >= 0 && t_rd + tmo > t_in0 && t_rd + tmo < t_in1;
    n_hit += hit;
    idn_env_log::info("test", $sformatf(
                      "round tmo %0d: read confirm %0d (expiry %0d), data input %0d..%0d, %s",
                      tmo,
                      t_rd,
                      t_rd + tmo,
                      t_in0,
                      t_in1,
                      $sformatf(
                          "program taken %0d, TIMEOUT %0d, program OP_DONE %0d: %s, status %s",
                          t_tk,
                          t_ev,
                          t_od,
                          hit ? "expiry in the data input" : "expiry outside the data input",
                          st.name()
                      )
                      ));
    if (t_ev < 0) idn_env_log::err("test", "no TIMEOUT event on the channel");
    if (intr && st != IDN_ST_RESET_ABORT)
      idn_env_log::err("test", $sformatf(
                       "%s: interrupted by the channel reset, status %s, RESET_ABORT expected",
                       p.str(),
                       st.name()
                       ));
    if (!intr && st != IDN_ST_OK)
      idn_env_log::err("test", $sformatf(
                       "%s: not interrupted (taken %0d, OP_DONE %0d, TIMEOUT %0d), status %s",
                       p.str(),
                       t_tk,
                       t_od,
                       t_ev,
                       st.name()
                       ));
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", "no error interrupt with CH_RESET");
    chk_free($sformatf("after the round with timeout %0d", tmo));
    blk++;
  endtask

  task body();
    longint t_rd, t_in0, t_in1, t_ev;
    longint target, c_in0, c_in1;
    int unsigned tmo;
    idn_cmd p, r;
    t = CFG.T_MIN;
    da = 0;
    db = (DPC > 1) ? 1 : 0;
    env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout
    fast_nand(800, 2000, 4000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    set_tmo(IDN_TMO_PROG, 40000);
    env.sync_ctl();
    // Calibration: the timeout long after the program's data input.
    tmo = 30000;
    round(tmo, t_rd, t_in0, t_in1, t_ev);
    // Offsets from the read confirm, from the calibration round: the middle of the data
    // input, then a quarter and three quarters into it.
    for (int k = 0; k < 3 && n_hit == 0; k++) begin
      longint f4 = (k == 0) ? 2 : (k == 1) ? 1 : 3;
      if (k == 0) begin
        if (t_rd < 0 || t_in0 < 0 || t_in1 < 0) begin
          idn_env_log::err("test", "calibration: read confirm or program data input not seen");
          break;
        end
        c_in0 = t_in0 - t_rd;
        c_in1 = t_in1 - t_rd;
      end
      target = c_in0 + (c_in1 - c_in0) * f4 / 4;
      tmo = (target > 100) ? int'(target) : 100;
      round(tmo, t_rd, t_in0, t_in1, t_ev);
    end
    if (n_hit == 0)
      idn_env_log::err("test", "no round put the timeout's expiry inside the data input");
    // Both dies serve programs and reads after the resets.
    for (int d = 0; d < 2; d++) begin
      int unsigned die = d ? db : da;
      p = mk(IDN_OPC_PROGRAM, die, 2'b11, 60, 0, '0, t);
      do_cmd(p, d);
      env.refm.inject_errors(die, 1, 60, 0, 1, t, t);
      r = mk(IDN_OPC_READ, die, 2'b11, 60, 0, '0, t);
      do_cmd(r, d);
    end
    chk_free("at the end");
  endtask
endclass

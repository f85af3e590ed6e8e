// idn_test_cb_cache_reset: a copyback program waiting in the sequencer behind a cache program
// during a channel reset (copyback chapter, Cache program, cache read, suspend; Channel reset
// and timeouts: program issued, cut at RESET_DONE). Die B (channel 0) is held by a long erase
// while a one-plane program P of B and a copyback C from die A (channel 1) to B are posted:
// C's read runs on A meanwhile, so when the erase ends both are ready and the scheduler runs
// P as a cache program with C's program as its follower, which the channel takes while P is
// still in its data input or busy. A read of die H (the other die of channel 0) that never
// becomes ready is posted early; its read timeout is set so that the channel reset falls
// between the channel's take of C's program and C's data input (a calibration round without
// the fault measures both; rounds aim at a quarter, a half and three quarters of that span).
// Per round: the hanging read completes TIMEOUT; P and C complete RESET_ABORT when the
// channel had taken them before the TIMEOUT event and no OP_DONE came before it, else OK
// (their pages unknown to the scoreboard); CH_RESET on the error interrupt; every buffer slot
// free again. At least one round must hit C waiting (taken, its data input not begun at the
// TIMEOUT event) with P carrying cache, or the test failed to reach its case. After the
// rounds a copyback to B and a program of B complete OK.
class idn_test_cb_cache_reset extends idn_test_cb_base;
  localparam logic [7:0] OP_ERASE1 = 8'h60;
  int unsigned da, db, dh;
  int unsigned blk = 360;
  int unsigned n_wait;  // rounds that reset the channel with C waiting in the sequencer
  longint r_conf;  // the read confirm of H after a round's start (the last round)

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;  // the same fetch delay every round
    env.cfg.fixed_lat_cyc = 40;
    env.set_watchdog(8_000_000);
  endfunction

  task set_tmo(idn_tmo_e k, int unsigned v);
    env.regs.write(idn_reg_model::TMO0 + 16'(4 * k), v);
  endtask

  function longint first_op(int unsigned d, logic [7:0] op, longint from);
    foreach (env.refm.die[d].cmd_log[j])
    if (env.refm.die[d].cmd_log[j].cyc > from && env.refm.die[d].cmd_log[j].op == op)
      return env.refm.die[d].cmd_log[j].cyc;
    return -1;
  endfunction

  // The destination sectors of a copyback unknown (its outcome is not predicted).
  function void dst_unknown(idn_cmd cb);
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      if (!cb.sect_mask[b]) continue;
      r = env.refm.pg(cb.dst_die, b / IDN_SPP_MAX, cb.dst_block, cb.dst_page);
      r.st[b%IDN_SPP_MAX] = idn_ref_page::PG_UNKNOWN;
    end
  endfunction

  // One round; tmo < 0: calibration (no hanging read). Returns, relative to the round's
  // start, the channel's take of C's program and C's first program command on B.
  task round(int tmo, output longint c_tk, output longint c_in);
    idn_cmd e, p, cb, rh;
    longint t0, t_ev = -1;
    longint tk[2], od[2];
    bit cache_p = 0;
    idn_status_e st;
    idn_cmd pc[2];
    prog_page(da, 2'b01, blk, 0, t_lo);
    if (tmo >= 0) begin
      set_tmo(IDN_TMO_READ, tmo);
      env.sync_ctl();
    end
    idn_unit_probe::chev.delete();
    env.fw.err_irq_seen = 0;
    t0 = env.evif.ccyc;
    // The hanging read first, while channel 0 is idle: its command goes out at once.
    if (tmo >= 0) begin
      rh = mk(IDN_OPC_READ, dh, 2'b01, blk + 9, 0, '0, t_lo);
      env.refm.die[dh].hang_read = 1;
      env.fw.submit(rh, 2);
      rh.exp_status  = IDN_ST_TIMEOUT;
      rh.chk_result  = 0;
      rh.chk_cbits   = 0;
      rh.chk_retries = 0;
      foreach (rh.exp_chk[j]) rh.exp_chk[j] = 0;
    end else begin
      // Calibration: a read of H that ends, posted as the hanging one is, for its confirm.
      rh = mk(IDN_OPC_READ, dh, 2'b01, 359, 0, '0, t_lo);
      env.fw.submit(rh, 2);
    end
    e = mk(IDN_OPC_ERASE, db, 2'b01, blk + 3, 0);
    env.fw.submit(e, 1);
    env.wait_core(200);
    p = mk(IDN_OPC_PROGRAM, db, 2'b01, blk + 1, 0, '0, t_lo);
    env.fw.submit(p, 1);
    cb = mk_cb(da, 2'b01, blk, 0, '0, t_lo, db, blk + 2, 0, t_lo);
    env.fw.submit(cb, 1);
    if (tmo >= 0) begin
      env.refm.expect_axi_err(p);  // page content unknown until the outcome is known
      p.exp_status  = IDN_ST_OK;
      p.any_status  = 1;
      p.alt_status  = '{IDN_ST_OK, IDN_ST_RESET_ABORT};
      cb.any_status = 1;
      cb.alt_status = '{IDN_ST_OK, IDN_ST_RESET_ABORT};
      dst_unknown(cb);
      wait_done(rh);
    end
    wait_done(p);
    wait_done(cb);
    env.fw.wait_idle();
    env.wait_core(2000);
    pc = '{p, cb};
    foreach (tk[i]) begin
      tk[i] = -1;
      od[i] = -1;
    end
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t v = idn_unit_probe::chev[j];
      if (v.ch != db / DPC) continue;
      if (v.what == 1 && v.kind == IDN_EV_TIMEOUT && t_ev < 0) t_ev = v.cyc;
      for (int i = 0; i < 2; i++) begin
        if (v.tag0 != pc[i].tag && v.tag1 != pc[i].tag) continue;
        if (v.what == 0 && v.kind == IDN_NOP_PROGRAM && v.ldie == db % DPC && tk[i] < 0) begin
          tk[i] = v.cyc;
          if (i == 0) cache_p = v.cache;
        end
        if (v.what == 1 && v.kind == IDN_EV_OP_DONE && v.ldie == db % DPC && od[i] < 0)
          od[i] = v.cyc;
      end
    end
    r_conf = first_op(dh, OP_READ2, t0);
    if (r_conf >= 0) r_conf -= t0;
    c_tk = (tk[1] < 0) ? -1 : tk[1] - t0;
    c_in = -1;
    if (tk[1] >= 0) begin
      // C's first 80h on B after P's.
      longint p_in = first_op(db, OP_PROG1, tk[0]);
      if (p_in >= 0) c_in = first_op(db, OP_PROG1, p_in);
      if (c_in >= 0) c_in -= t0;
    end
    for (int i = 0; i < 2; i++) begin
      bit intr = tk[i] >= 0 && t_ev >= 0 && tk[i] < t_ev && (od[i] < 0 || od[i] > t_ev);
      st = idn_status_e'(pc[i].cpl[1]);
      if (tmo >= 0 && intr && st != IDN_ST_RESET_ABORT)
        idn_env_log::err(
            "test", $sformatf(
            "%s: taken before the reset, %s, RESET_ABORT expected", pc[i].str(), st.name()));
      if (!intr && st != IDN_ST_OK)
        idn_env_log::err("test", $sformatf("%s: not cut by a reset, %s", pc[i].str(), st.name()));
    end
    idn_env_log::info("test", $sformatf(
                      "round tmo %0d: P taken %0d (cache %0d), C taken %0d, C data input %0d, %s",
                      tmo,
                      (tk[0] < 0) ? -1 : tk[0] - t0,
                      cache_p,
                      c_tk,
                      c_in,
                      $sformatf(
                          "TIMEOUT %0d: P %s, C %s",
                          (t_ev < 0) ? -1 : t_ev - t0,
                          idn_status_e'(p.cpl[1]),
                          idn_status_e'(cb.cpl[1])
                      )
                      ));
    if (tmo >= 0) begin
      if (t_ev < 0) idn_env_log::err("test", "no TIMEOUT event on the channel");
      if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
        idn_env_log::err("test", "no error interrupt with CH_RESET");
      if (cache_p && tk[1] >= 0 && t_ev > tk[1] && (c_in < 0 || t_ev - t0 < c_in)) n_wait++;
    end
    chk_free($sformatf("after the round with timeout %0d", tmo));
    blk += 10;
  endtask

  task body();
    longint c_tk, c_in, tk0, in0, rc0;
    idn_cmd cb, p;
    da = (NUM_CH > 1) ? DPC : 0;
    db = (DPC > 1) ? 1 : 0;
    dh = 0;
    if (DPC < 2 || NUM_CH < 2) begin
      idn_env_log::err("test", "needs two dies per channel and two channels");
      return;
    end
    env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout
    fast_nand(800, 2000, 20000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    set_tmo(IDN_TMO_PROG, 40000);
    set_tmo(IDN_TMO_ERASE, 80000);
    env.sync_ctl();
    prog_page(dh, 2'b01, 359, 0, t_lo);
    round(-1, tk0, in0);
    rc0 = r_conf;
    if (tk0 < 0 || in0 < 0 || rc0 < 0) begin
      idn_env_log::err("test", "calibration: C's program not taken, or no data input or read seen");
      return;
    end
    // The hanging read's timeout runs from its confirm (rc0 after the round's start, as in
    // the calibration): aimed at a quarter, a half and three quarters of C's wait.
    for (int k = 0; k < 3 && n_wait == 0; k++) begin
      longint tgt = tk0 + (in0 - tk0) * (k + 1) / 4;
      round(int'((tgt > rc0 + 100) ? tgt - rc0 : 100), c_tk, c_in);
    end
    if (n_wait == 0)
      idn_env_log::err("test", "no round reset the channel with the copyback program waiting");
    // B works after the resets.
    prog_page(da, 2'b01, blk, 0, t_lo);
    cb = mk_cb(da, 2'b01, blk, 0, '0, t_lo, db, blk + 1, 0, t_lo);
    cb_and_read(cb, 0);
    req_status(cb, IDN_ST_OK, "copyback after the resets");
    p = mk(IDN_OPC_PROGRAM, db, 2'b01, blk + 2, 0, '0, t_lo);
    do_cmd(p, 1);
    chk_free("at the end");
  endtask
endclass

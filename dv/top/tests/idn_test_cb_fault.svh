// idn_test_cb_fault: copyback under aborts and channel resets (copyback chapter, Abort and
// Channel reset and timeouts), one per +mode=:
// abort  an abort at each phase: (1) the read queued behind a long erase of the source die,
//        (2) the read streaming out (after the tag's first decode job), (3) between read and
//        program during the re-encode (after the tag's first encode job; the destination die
//        busy with an erase), (4) the program queued behind that erase, (5) the program past
//        its confirm. The phase the abort met is read from the unit probe and the command
//        logs at the abort's register write: ABORTED for the first three (no program
//        command to the destination), the program's real status for the last two. Each:
//        one completion, every slot free after, the next command of the tag OK.
// reset  (a) a channel reset of the source channel (another die's read timeout) while the
//        copyback read is in the array: the read is issued again, OK; (b) a channel reset of
//        the destination channel during the copyback program's data input (rounds placed by
//        a calibration round): RESET_ABORT when the program was cut (taken before the
//        TIMEOUT event, no OP_DONE before it), else OK; one round must cut it with its
//        TIMEOUT event inside the data input (or at its end: the channel resets after the
//        running bus job); (c) the
//        source read's own timeout with source and destination on one channel: TIMEOUT, no
//        program; (d) the destination program's own timeout: TIMEOUT. CH_RESET each time and,
//        after (c) and (d), the error log's tag and timed-out die; every slot free after, the
//        dies usable after (a copyback on each).
class idn_test_cb_fault extends idn_test_cb_base;
  int unsigned d_ch, d_x, d_x2;
  int unsigned blk = 300;
  int unsigned n_cut;
  int unsigned n_in_din;  // rounds whose reset came during the program's data input

  function new(idn_env env);
    super.new(env);
    d_ch = (DPC > 1) ? 1 : 0;
    d_x  = (NUM_CH > 1) ? DPC : 0;
    d_x2 = d_x + ((DPC > 1) ? 1 : 0);
  endfunction

  virtual function void configure();
    env.set_watchdog(30_000_000);
  endfunction

  task set_tmo(idn_tmo_e k, int unsigned v);
    env.regs.write(idn_reg_model::TMO0 + 16'(4 * k), v);
  endtask

  // The tag is taken out of the free list, so that the next command can use it.
  function void take_tag(int unsigned tag);
    foreach (env.fw.tag_free[i])
    if (env.fw.tag_free[i] == tag) begin
      env.fw.tag_free.delete(i);
      return;
    end
  endfunction

  // Mark the destination sectors of a copyback unknown (its outcome is not predicted).
  function void dst_unknown(idn_cmd cb);
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      if (!cb.sect_mask[b]) continue;
      r = env.refm.pg(cb.dst_die, b / IDN_SPP_MAX, cb.dst_block, cb.dst_page);
      r.st[b%IDN_SPP_MAX] = idn_ref_page::PG_UNKNOWN;
    end
  endfunction

  function longint first_op(int unsigned die, logic [7:0] op, longint from);
    foreach (env.refm.die[die].cmd_log[j])
    if (env.refm.die[die].cmd_log[j].cyc >= from && env.refm.die[die].cmd_log[j].op == op)
      return env.refm.die[die].cmd_log[j].cyc;
    return -1;
  endfunction

  // One abort phase. The copyback goes from die 0 to d_x, two planes, on a fresh source.
  task abort_phase(int unsigned ph);
    idn_cmd e, cb, nx;
    longint t0, w0;
    int unsigned nres, nenc;
    idn_unit_probe::sres_t q[$];
    idn_unit_probe::ejob_t qe[$];
    bit must_abort;
    string what;
    idn_status_e got;
    prog_page(0, planes2, blk, 0, t_lo);
    t0 = env.evif.ccyc;
    if (ph == 1) begin  // the source die busy with a long erase
      e = mk(IDN_OPC_ERASE, 0, 2'b01, blk + 2, 0);
      env.fw.submit(e, 1);
      env.wait_core(500);
    end
    if (ph >= 3) begin  // the destination die busy with a long erase
      e = mk(IDN_OPC_ERASE, d_x, 2'b01, blk + 2, 0);
      env.fw.submit(e, 1);
      env.wait_core(500);
    end
    cb = mk_cb(0, planes2, blk, 0, '0, t_lo, d_x, blk + 1, 0, t_lo);
    env.fw.submit(cb, 0);
    // The abort point.
    w0 = env.evif.ccyc;
    case (ph)
      1: env.wait_core(3000);
      2:
      while (idn_unit_probe::n_djob(
          cb.tag, t0
      ) == 0 && env.evif.ccyc - w0 < 200_000)
        env.wait_core(1);
      3: begin
        do begin
          env.wait_core(1);
          idn_unit_probe::ejobs(cb.tag, t0, qe);
        end while (qe.size() == 0 && env.evif.ccyc - w0 < 200_000);
      end
      4: begin
        do begin
          env.wait_core(10);
          idn_unit_probe::ejobs(cb.tag, t0, qe);
        end while (qe.size() < cb.nsect() && env.evif.ccyc - w0 < 200_000);
        env.wait_core(2000);
      end
      default:
      while (first_op(d_x, 8'h10, w0) < 0 && env.evif.ccyc - w0 < 400_000) env.wait_core(1);
    endcase
    // What the abort meets: sector results and encode jobs of the tag so far, and whether
    // the program command reached the destination.
    idn_unit_probe::results(cb.tag, t0, env.evif.ccyc, q);
    idn_unit_probe::ejobs(cb.tag, t0, qe);
    nres = q.size();
    nenc = qe.size();
    case (ph)
      1: begin
        must_abort = nres == 0;
        what = "read queued";
      end
      2: begin
        must_abort = nres < cb.nsect();
        what = "read streaming";
      end
      3: begin
        must_abort = nenc < cb.nsect();
        what = "re-encode";
      end
      4: begin
        must_abort = 0;
        what = "program queued";
      end
      default: begin
        must_abort = 0;
        what = "program past its confirm";
      end
    endcase
    if (ph <= 3 && !must_abort)
      idn_env_log::err(
          "test", $sformatf(
          "abort phase %0d (%s) not reached: %0d results, %0d encode jobs", ph, what, nres, nenc));
    if (ph == 4 && (nenc != cb.nsect() || first_op(d_x, OP_PROG1, t0) >= 0))
      idn_env_log::err("test", $sformatf(
                       "abort phase 4: %0d encode jobs, program command at %0d: not queued",
                       nenc,
                       first_op(
                           d_x, OP_PROG1, t0
                       )
                       ));
    if (ph <= 3) env.refm.cb_cancel(cb, IDN_ST_ABORTED);
    env.cov.sample_abort(ph <= 2 ? ph - 1 : 2);
    env.fw.abort(cb.tag);
    wait_done(cb);
    got = idn_status_e'(cb.cpl[1]);
    idn_env_log::info("test", $sformatf(
                      "abort phase %0d (%s): %0d results, %0d encode jobs at the abort; %s",
                      ph,
                      what,
                      nres,
                      nenc,
                      got.name()
                      ));
    if (ph <= 3) begin
      req_status(cb, IDN_ST_ABORTED, what);
      chk_no_prog_cmd(d_x, t0, $sformatf("copyback aborted (%s)", what));
    end else req_status(cb, IDN_ST_OK, what);
    env.fw.wait_idle();
    chk_free($sformatf("after the abort (%s)", what));
    // The next command of the tag.
    take_tag(cb.tag);
    nx = mk_cb(0, planes2, blk, 0, '0, t_lo, d_x, blk + 1, 1, t_lo);
    env.fw.submit(nx, 0, cb.tag);
    wait_done(nx);
    req_status(nx, IDN_ST_OK, "the next copyback of the tag");
    blk += 3;
  endtask

  task run_abort();
    env.set_die_times(800, 2000, 60000);
    for (int ph = 1; ph <= 5; ph++) abort_phase(ph);
  endtask

  // A read on die d that never becomes ready: TIMEOUT expected.
  function idn_cmd hang_read(int unsigned d, int unsigned ring);
    idn_cmd rh = mk(IDN_OPC_READ, d, 2'b01, blk + 9, 0, '0, t_lo);
    env.refm.die[d].hang_read = 1;
    return rh;
  endfunction

  function void expect_tmo(idn_cmd c);
    c.exp_status  = IDN_ST_TIMEOUT;
    c.chk_result  = 0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
  endfunction

  // The error log names the last die timeout: its tag and the timed-out die (register
  // chapter; copyback chapter, Registers and interrupts).
  task chk_err_log(int unsigned die, int unsigned tag, string what);
    logic [31:0] l0, l1;
    env.regs.read(idn_reg_model::ERR_LOG0, l0);
    env.regs.read(idn_reg_model::ERR_LOG1, l1);
    if (l1[7:0] != 8'd4 || l1[15:8] != 8'(die))
      idn_env_log::err("test", $sformatf(
                       "%s: ERR_LOG1 %08h, die timeout of die %0d expected", what, l1, die));
    if (l0[7:0] != 8'(tag))
      idn_env_log::err("test", $sformatf("%s: ERR_LOG0 %08h, tag %0d expected", what, l0, tag));
  endtask

  task chk_ch_reset(string what);
    env.wait_core(2000);
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", $sformatf("%s: no error interrupt with CH_RESET", what));
    env.fw.err_irq_seen = 0;
  endtask

  // (a) source channel reset while the copyback read is in the array.
  task reset_read();
    idn_cmd rh, cb;
    longint t0;
    env.refm.die[0].t_r = 6000;
    prog_page(0, 2'b01, blk, 0, t_lo);
    set_tmo(IDN_TMO_READ, 8000);
    env.sync_ctl();
    idn_unit_probe::chev.delete();
    t0 = env.evif.ccyc;
    rh = hang_read(d_ch, 1);
    env.fw.submit(rh, 1);
    expect_tmo(rh);
    env.wait_core(4000);
    cb = mk_cb(0, 2'b01, blk, 0, '0, t_lo, d_x, blk + 1, 0, t_lo);
    env.fw.submit(cb, 0);
    wait_done(rh);
    wait_done(cb);
    req_status(rh, IDN_ST_TIMEOUT, "hanging read");
    req_status(cb, IDN_ST_OK, "copyback read cut by a channel reset");
    if (n_chops(cb.tag, IDN_NOP_READ, t0) < 2)
      idn_env_log::err("test", $sformatf(
                       "%s: %0d read operations: the reset did not cut the read (case not reached)",
                       cb.str(),
                       n_chops(
                           cb.tag, IDN_NOP_READ, t0
                       )
                       ));
    chk_ch_reset("source channel reset");
    env.refm.die[0].t_r = 800;
    chk_free("after the source channel reset");
    blk += 2;
  endtask

  // (b) one round: the destination channel reset at offset off from the copyback's submit.
  task reset_prog_round(longint off, longint tgt, output longint t_in0, output longint t_in1);
    idn_cmd rh, cb;
    longint t0, t_tk = -1, t_ev = -1, t_od = -1;
    bit intr;
    idn_status_e st;
    prog_page(0, planes2, blk, 0, t_lo);
    idn_unit_probe::chev.delete();
    t0 = env.evif.ccyc;
    cb = mk_cb(0, planes2, blk, 0, '0, t_lo, d_x, blk + 1, 0, t_lo);
    env.fw.submit(cb, 0);
    if (off >= 0) begin
      cb.any_status = 1;
      cb.alt_status = '{IDN_ST_OK, IDN_ST_RESET_ABORT};
      dst_unknown(cb);
      env.wait_core(off);
      rh = hang_read(d_x2, 1);
      env.fw.submit(rh, 1);
      expect_tmo(rh);
      wait_done(rh);
    end
    wait_done(cb);
    env.fw.wait_idle();
    t_in0 = first_op(d_x, OP_PROG1, t0);
    t_in1 = (t_in0 < 0) ? -1 : first_op(d_x, 8'h10, t_in0);
    if (t_in0 >= 0) t_in0 -= t0;
    if (t_in1 >= 0) t_in1 -= t0;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.ch != d_x / DPC) continue;
      if (e.what == 1 && e.kind == IDN_EV_TIMEOUT && t_ev < 0) t_ev = e.cyc;
      if (e.what == 0 && e.kind == IDN_NOP_PROGRAM && (e.tag0 == cb.tag || e.tag1 == cb.tag) &&
          t_tk < 0)
        t_tk = e.cyc;
      if (e.what == 1 && e.kind == IDN_EV_OP_DONE && e.ldie == d_x % DPC &&
          (e.tag0 == cb.tag || e.tag1 == cb.tag) && t_od < 0)
        t_od = e.cyc;
    end
    st   = idn_status_e'(cb.cpl[1]);
    intr = t_tk >= 0 && t_ev >= 0 && t_tk < t_ev && (t_od < 0 || t_od > t_ev);
    idn_env_log::info("test", $sformatf(
                      "program reset round at %0d: data input %0d..%0d, taken %0d, %s",
                      off,
                      t_in0,
                      t_in1,
                      (t_tk < 0) ? -1 : t_tk - t0,
                      $sformatf(
                          "TIMEOUT %0d, OP_DONE %0d (-1: none): %s",
                          (t_ev < 0) ? -1 : t_ev - t0,
                          (t_od < 0) ? -1 : t_od - t0,
                          st.name()
                      )
                      ));
    if (off >= 0) begin
      // The expiry was aimed at cycle tgt of the data input; the channel acts on it after
      // its running bus job, so a TIMEOUT event inside the data input window or just at its
      // end counts as a reset during the data input.
      if (intr && t_ev >= 0 && t_in0 >= 0 && t_ev - t0 > t_in0 && t_ev - t0 <= t_in1 + 200)
        n_in_din++;
      idn_env_log::info("test", $sformatf("the round's expiry aimed at %0d", tgt));
      if (intr) n_cut++;
      if (intr && st != IDN_ST_RESET_ABORT)
        idn_env_log::err("test", $sformatf(
                         "%s: cut by the reset, %s, RESET_ABORT expected", cb.str(), st.name()));
      if (!intr && st != IDN_ST_OK)
        idn_env_log::err("test", $sformatf("%s: not cut by the reset, %s", cb.str(), st.name()));
      chk_ch_reset("destination channel reset");
    end
    chk_free("after a destination channel reset round");
    blk += 2;
  endtask

  // The hanging read of the destination channel is posted well before the copyback
  // program's data input (the channel is idle then, so its command goes out at once) with a
  // read timeout that expires a quarter, a half or three quarters into that data input
  // (measured by a calibration round without a reset).
  task reset_prog();
    longint c0, c1, d0, d1, tgt, off;
    set_tmo(IDN_TMO_READ, 1500);
    env.sync_ctl();
    reset_prog_round(-1, 0, c0, c1);  // calibration
    if (c0 < 0 || c1 < 0) begin
      idn_env_log::err("test", "calibration: no program data input seen");
      return;
    end
    off = (c0 > 3100) ? c0 - 3000 : 100;
    for (int k = 0; k < 3 && n_in_din == 0; k++) begin
      tgt = c0 + (c1 - c0) * (k + 1) / 4;
      set_tmo(IDN_TMO_READ, int'(tgt - off));
      env.sync_ctl();
      reset_prog_round(off, tgt, d0, d1);
    end
    if (n_cut == 0) idn_env_log::err("test", "no round cut the copyback program by the reset");
    if (n_in_din == 0)
      idn_env_log::err("test", "no round put the reset inside the copyback program's data input");
  endtask

  // (c) the source read's own timeout, source and destination on channel 0.
  task reset_src_tmo();
    idn_cmd cb;
    longint t0;
    set_tmo(IDN_TMO_READ, 8000);
    env.sync_ctl();
    prog_page(0, 2'b01, blk, 0, t_lo);
    t0 = env.evif.ccyc;
    env.refm.die[0].hang_read = 1;
    cb = mk_cb(0, 2'b01, blk, 0, '0, t_lo, d_ch, blk + 1, 0, t_lo);
    env.fw.submit(cb, 0);
    env.refm.cb_cancel(cb, IDN_ST_TIMEOUT);
    wait_done(cb);
    req_status(cb, IDN_ST_TIMEOUT, "copyback whose source read times out");
    chk_no_prog_cmd(d_ch, t0, "copyback whose source read timed out");
    chk_err_log(0, cb.tag, "source read timeout");
    chk_ch_reset("source read timeout");
    chk_free("after the source read timeout");
    blk += 2;
  endtask

  // (d) the destination program's own timeout.
  task reset_dst_tmo();
    idn_cmd cb;
    set_tmo(IDN_TMO_PROG, 20000);
    env.sync_ctl();
    prog_page(d_x, 2'b01, blk, 0, t_lo);
    env.refm.die[0].hang_prog = 1;
    cb = mk_cb(d_x, 2'b01, blk, 0, '0, t_lo, 0, blk + 1, 0, t_lo);
    env.fw.submit(cb, 0);
    cb.exp_status  = IDN_ST_TIMEOUT;
    cb.chk_cbits   = 0;
    cb.chk_retries = 0;
    dst_unknown(cb);
    wait_done(cb);
    req_status(cb, IDN_ST_TIMEOUT, "copyback whose program times out");
    chk_err_log(0, cb.tag, "destination program timeout");
    chk_ch_reset("destination program timeout");
    chk_free("after the destination program timeout");
    blk += 2;
  endtask

  task run_reset();
    idn_cmd cb;
    env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    set_tmo(IDN_TMO_PROG, 40000);
    env.sync_ctl();
    reset_read();
    reset_prog();
    reset_src_tmo();
    reset_dst_tmo();
    set_tmo(IDN_TMO_READ, 40000);
    set_tmo(IDN_TMO_PROG, 40000);
    env.sync_ctl();
    // The dies are usable after.
    foreach (env.refm.die[d]) begin
      if (!(d inside {0, d_ch, d_x, d_x2})) continue;
      prog_page(d, 2'b01, blk, 0, t_lo);
      cb = mk_cb(d, 2'b01, blk, 0, '0, t_lo, d, blk, 1, t_lo);
      cb_and_read(cb, 0);
      req_status(cb, IDN_ST_OK, "copyback after the resets");
    end
    chk_free("at the end");
  endtask

  task body();
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "abort";
    fast_nand();
    case (mode)
      "abort": run_abort();
      "reset": run_reset();
      default: idn_env_log::err("test", $sformatf("unknown mode %s", mode));
    endcase
    if (env.sb.n_cb == 0) idn_env_log::err("test", "no copyback completed");
  endtask
endclass

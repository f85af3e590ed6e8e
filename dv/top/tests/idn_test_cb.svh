// idn_test_cb: directed copyback tests (copyback chapter; top-level test plan, Copyback),
// one per +mode=:
// basic    one-plane copybacks at one t: the same die to another block, the same block to
//          another page, another die of the channel, across channels both ways; OK, the
//          destination on the die, the re-encode jobs, a read of the destination after;
//          four invalid copybacks (destination die, t, page, reserved byte): INVALID.
// tswitch  source t_lo to destination t_hi and back (datacenter 40/72, boot 4/8), one and two
//          planes, one channel and across: the bytes after the last destination area still
//          erased, read back at the destination t.
// errors   1, t/2 and t bit errors per source sector (parity, last lane block, anywhere): OK
//          with the source read's corrected bits; the destination read back has none.
// 2plane   two-plane copybacks, whole pages and masks with holes on both planes: one read
//          and one program operation of the tag (unit probe); the unselected destination
//          sectors read as erased.
// uncorr   a t+1 source sector: UNCORR without retry, no program command, every slot free;
//          retry cleared at entry first+1: OK after two attempts, every sector read again, the
//          default level restored; retries exhausted: UNCORR; an erased source sector:
//          UNCORR with the erased sectors in result and erased_mask, no retry, no program.
// prog_fail a destination status failure on plane 1 of a two-plane copyback (PROG_FAIL 10b,
//          the source intact), on a one-plane copyback (01b), then the copyback again to
//          another page (OK).
// order    a program of the source page and an erase of the destination block posted just
//          before the copyback, reads of the destination block posted just after, two
//          copybacks crossing each other's blocks (the second's read after the first's
//          program).
// Expected completions and data from the reference model; the scoreboard checks every
// copyback's destination page on the die and that no copyback moves AXI data.
class idn_test_cb extends idn_test_cb_base;
  int unsigned d_ch;  // another die of channel 0
  int unsigned d_x;  // a die of channel 1
  int unsigned blk = 100;  // next fresh block

  function new(idn_env env);
    super.new(env);
    d_ch = (DPC > 1) ? 1 : 0;
    d_x  = (NUM_CH > 1) ? DPC : 0;
  endfunction

  virtual function void configure();
    env.cfg.backpressure(30);
    env.set_watchdog(20_000_000);
  endfunction

  // One copyback of a freshly programmed source page, its checks and the read after.
  task one_cb(int unsigned sdie, logic [1:0] planes, int unsigned sblk, int unsigned spg,
              logic [31:0] smask, int unsigned st, int unsigned ddie, int unsigned dblk,
              int unsigned dpg, int unsigned dt, bit prog_src = 1, output idn_cmd cb);
    longint t0;
    if (prog_src) prog_page(sdie, planes, sblk, spg, st);
    cb = mk_cb(sdie, planes, sblk, spg, smask, st, ddie, dblk, dpg, dt);
    t0 = env.evif.ccyc;
    cb_and_read(cb, sdie % 4);
    req_status(cb, cb.exp_status, "copyback");
    if (cb.exp_status == IDN_ST_OK) begin
      chk_ejobs(cb, t0);
      chk_tail_erased(cb);
    end
  endtask

  task run_basic();
    idn_cmd cb;
    int unsigned t = t_lo;
    one_cb(0, 2'b01, blk, 0, '0, t, 0, blk + 1, 0, t, 1, cb);  // same die, another block
    one_cb(0, 2'b01, blk, 1, '0, t, 0, blk, 5, t, 1, cb);  // same block, another page
    one_cb(0, 2'b01, blk, 2, '0, t, d_ch, blk + 2, 0, t, 1, cb);  // another die, one channel
    one_cb(0, 2'b01, blk, 3, '0, t, d_x, blk + 3, 0, t, 1, cb);  // across channels
    one_cb(d_x, 2'b01, blk + 4, 0, '0, t, 0, blk + 5, 0, t, 1, cb);  // and back
    // A partial sector mask of a one-plane page.
    one_cb(d_ch, 2'b01, blk + 6, 0, 32'h5 & full_mask(2'b01), t, d_x, blk + 7, 0, t, 1, cb);
    // Invalid copybacks (interface chapter): destination die out of range, destination t
    // outside T_MIN..T_MAX, destination page beyond the page bits, reserved byte 17 set.
    for (int k = 0; k < 4; k++) begin
      longint t0 = env.evif.ccyc;
      cb = mk_cb(0, 2'b01, blk, 0, '0, t, d_x, blk + 1, 0, t);
      case (k)
        0: cb.dst_die = NUM_DIES;
        1: cb.dst_t = CFG.T_MAX + 1;
        2: cb.dst_page = 1 << env.regs.get(idn_reg_model::ADDR_FMT) [3:0];
        default: cb.cb_rsvd = 1;
      endcase
      do_cmd(cb, 0);
      req_status(cb, IDN_ST_INVALID, "invalid copyback");
      if (n_ops(0, OP_READ2, t0) != 0) idn_env_log::err("test", "invalid copyback read the source");
    end
    blk += 8;
    chk_free("after the basic copybacks");
  endtask

  task run_tswitch();
    idn_cmd cb;
    for (int np = 0; np < 2; np++) begin
      logic [1:0] pl = np ? planes2 : 2'b01;
      for (int dir = 0; dir < 2; dir++) begin
        int unsigned st = dir ? t_hi : t_lo;
        int unsigned dt = dir ? t_lo : t_hi;
        one_cb(0, pl, blk, 0, '0, st, d_ch, blk + 1, 0, dt, 1, cb);  // one channel
        one_cb(0, pl, blk, 1, '0, st, d_x, blk + 1, 1, dt, 1, cb);  // across channels
        blk += 2;
      end
    end
    chk_free("after the t-changing copybacks");
  endtask

  task run_errors();
    idn_cmd cb, r;
    for (int k = 0; k < 2; k++) begin
      int unsigned st = k ? t_hi : t_lo;
      int unsigned sdie = k ? d_x : 0;
      int unsigned ddie = k ? 0 : d_ch;
      int unsigned q = 0;
      logic [31:0] fm = full_mask(planes2);
      prog_page(sdie, planes2, blk, 0, st);
      for (int b = 0; b < 32; b++) begin
        int unsigned n;
        if (!fm[b]) continue;
        case (q % 3)
          0: n = 1;
          1: n = st / 2;
          default: n = st;
        endcase
        env.refm.inject_errors(sdie, b / IDN_SPP_MAX, blk, 0, b % IDN_SPP_MAX, n, st,
                               (q / 3) % 3 == 0 ? 1 : ((q / 3) % 3 == 1 ? 2 : 0));
        q++;
      end
      cb = mk_cb(sdie, planes2, blk, 0, '0, st, ddie, blk + 1, 0, k ? t_lo : t_hi);
      do_cmd(cb, 0);
      req_status(cb, IDN_ST_OK, "copyback of a corrected source");
      if (cb.exp_tot == 0) idn_env_log::err("test", "no corrected bits predicted: no stimulus");
      r = mk_rd_dst(cb);
      do_cmd(r, 1);
      req_status(r, IDN_ST_OK, "read of the destination");
      if ({r.cpl[13], r.cpl[12]} != 0 || r.cpl[14] != 0)
        idn_env_log::err("test", $sformatf(
                         "%s: %0d corrected bits in the destination, none expected",
                         r.str(),
                         {
                           r.cpl[13], r.cpl[12]
                         }
                         ));
      blk += 2;
    end
    chk_free("after the corrected copybacks");
  endtask

  task run_2plane();
    idn_cmd cb, r;
    logic [31:0] holes = 32'h0;
    logic [31:0] fm = full_mask(planes2);
    for (int b = 0; b < 32; b++)
      if (fm[b] && ((b % IDN_SPP_MAX) % 2 == (b / IDN_SPP_MAX))) holes[b] = 1;
    for (int x = 0; x < 4; x++) begin
      logic [31:0] m = (x % 2) ? holes : '0;
      int unsigned ddie = (x < 2) ? d_ch : d_x;
      longint t0;
      prog_page(0, planes2, blk, 0, t_lo);
      idn_unit_probe::chev.delete();
      t0 = env.evif.ccyc;
      cb = mk_cb(0, planes2, blk, 0, m, t_lo, ddie, blk + 1, 0, t_lo);
      do_cmd(cb, x % 4);
      req_status(cb, IDN_ST_OK, "two-plane copyback");
      if (n_chops(cb.tag, IDN_NOP_READ, t0) != 1 || n_chops(cb.tag, IDN_NOP_PROGRAM, t0) != 1)
        idn_env_log::err("test", $sformatf(
                         "%s: %0d read and %0d program operations of the tag, one each expected",
                         cb.str(),
                         n_chops(
                             cb.tag, IDN_NOP_READ, t0
                         ),
                         n_chops(
                             cb.tag, IDN_NOP_PROGRAM, t0
                         )
                         ));
      chk_ejobs(cb, t0);
      // The whole destination page: the unselected sectors read as erased.
      r = mk(IDN_OPC_READ, ddie, planes2, blk + 1, 0, '0, t_lo);
      do_cmd(r, 0);
      blk += 2;
    end
    chk_free("after the two-plane copybacks");
  endtask

  task run_uncorr();
    idn_cmd cb;
    longint t0;
    logic [31:0] level;
    int unsigned t = t_lo;
    int unsigned s = (SPP > 1) ? 1 : 0;
    retry_setup();
    level = env.regs.get(idn_reg_model::RETRY0 + 16'(4 * 3));
    // (a) t+1 errors in sector s, no retry: UNCORR, no program command, no slot held.
    prog_page(0, 2'b01, blk, 0, t);
    env.refm.inject_errors(0, 0, blk, 0, s, t + 1, t, 0, 1, level);
    t0 = env.evif.ccyc;
    cb = mk_cb(0, 2'b01, blk, 0, '0, t, d_x, blk + 1, 0, t);
    env.fw.submit(cb, 0);
    if (cb.exp_status != IDN_ST_UNCORR)
      idn_env_log::err("test", $sformatf(
                       "%s: the reference decoder delivers the t+1 sector: no stimulus", cb.str()));
    wait_done(cb);
    req_status(cb, cb.exp_status, "copyback of an uncorrectable source");
    chk_no_prog_cmd(d_x, t0, "uncorrectable copyback");
    chk_free("after the uncorrectable copyback");
    // (b) the same source with retry: entry first+1 (3) clears the sector: two attempts, OK.
    t0 = env.evif.ccyc;
    cb = mk_cb(0, 2'b01, blk, 0, '0, t, d_x, blk + 1, 1, t);
    cb.retry_ctl = 8'h83;  // enabled, three attempts
    cb.retry_first = 8'h02;
    do_cmd(cb, 0);
    req_status(cb, IDN_ST_OK, "copyback cleared by retry");
    if (cb.exp_retries != 2)
      idn_env_log::err("test", $sformatf(
                       "%s: %0d retries predicted, 2 expected", cb.str(), cb.exp_retries));
    chk_reread(cb, t0, 3);
    chk_level_before(0, cb);
    begin
      idn_cmd r = mk_rd_dst(cb);
      do_cmd(r, 0);
    end
    // (c) retries exhausted: one attempt at entry 2, which does not clear.
    t0 = env.evif.ccyc;
    cb = mk_cb(0, 2'b01, blk, 0, '0, t, d_x, blk + 1, 2, t);
    cb.retry_ctl = 8'h81;
    cb.retry_first = 8'h02;
    do_cmd(cb, 0);
    req_status(cb, IDN_ST_UNCORR, "copyback with retries exhausted");
    chk_no_prog_cmd(d_x, t0, "copyback with retries exhausted");
    chk_level_before(0, cb);
    // (d) an erased source sector: a page programmed on plane 0 only (the whole page on a
    // one-plane configuration is left erased), copied with retry enabled: UNCORR at once.
    if (CFG.PLANES > 1) prog_page(d_ch, 2'b01, blk + 2, 0, t);
    t0 = env.evif.ccyc;
    cb = mk_cb(d_ch, planes2, blk + 2, 0, '0, t, d_x, blk + 3, 0, t);
    cb.retry_ctl = 8'h83;
    cb.retry_first = 8'h02;
    do_cmd(cb, 1);
    req_status(cb, IDN_ST_UNCORR, "copyback of an erased source sector");
    if (cb.exp_erased == 0) idn_env_log::err("test", "no erased source sector predicted");
    chk_no_prog_cmd(d_x, t0, "copyback of an erased source sector");
    foreach (env.refm.die[d_ch].feat_log[j])
      if (env.refm.die[d_ch].feat_log[j].cyc >= t0)
        idn_env_log::err("test", $sformatf(
                         "%s: set features at %0d: an erased sector is not retried",
                         cb.str(),
                         env.refm.die[d_ch].feat_log[j].cyc
                         ));
    blk += 4;
    chk_free("after the failed copybacks");
  endtask

  // Every selected sector of the copyback has one codec result per attempt (the whole
  // selection re-read on every retry).
  function void chk_reread(idn_cmd cb, longint t0, int unsigned attempts);
    idn_unit_probe::sres_t q[$];
    idn_unit_probe::results(cb.tag, t0, env.evif.ccyc, q);
    for (int b = 0; b < 32; b++) begin
      int n = 0;
      if (!cb.sect_mask[b]) continue;
      foreach (q[j]) if (q[j].sect == idn_ref_model::dense(b)) n++;
      if (n != attempts)
        idn_env_log::err("test", $sformatf(
                         "%s: sector %0d has %0d codec results, one per attempt (%0d) expected",
                         cb.str(),
                         b,
                         n,
                         attempts
                         ));
    end
  endfunction

  // The last read-retry feature write to die before the completion restored the default.
  function void chk_level_before(int unsigned die, idn_cmd cb);
    logic [31:0] v = 32'hFFFF_FFFF;
    longint at = -1;
    foreach (env.refm.die[die].feat_log[j])
    if (env.refm.die[die].feat_log[j].cyc <= cb.cpl_cyc) begin
      v  = env.refm.die[die].feat_log[j].val;
      at = env.refm.die[die].feat_log[j].cyc;
    end
    if (at < 0 || v != env.regs.get(idn_reg_model::RETRY_DEFAULT))
      idn_env_log::err("test", $sformatf(
                       "%s: last read level written before the completion %08h (at %0d), %s",
                       cb.str(),
                       v,
                       at,
                       "the default expected"
                       ));
  endfunction

  task run_prog_fail();
    idn_cmd cb, r;
    int unsigned t = t_lo;
    prog_page(0, planes2, blk, 0, t);
    if (CFG.PLANES > 1) begin
      env.refm.inject_prog_fail(d_x, 1);
      cb = mk_cb(0, planes2, blk, 0, '0, t, d_x, blk + 1, 0, t);
      do_cmd(cb, 0);
      req_status(cb, IDN_ST_PROG_FAIL, "two-plane copyback, plane 1 fails");
      if (cb.exp_result != 32'h2)
        idn_env_log::err("test", $sformatf("%s: result %08h predicted", cb.str(), cb.exp_result));
    end
    r = mk(IDN_OPC_READ, 0, planes2, blk, 0, '0, t);  // the source is intact
    do_cmd(r, 0);
    env.refm.inject_prog_fail(d_x, 0);
    cb = mk_cb(0, 2'b01, blk, 0, '0, t, d_x, blk + 1, 1, t);
    do_cmd(cb, 0);
    req_status(cb, IDN_ST_PROG_FAIL, "one-plane copyback fails");
    if (cb.exp_result != 32'h1)
      idn_env_log::err("test", $sformatf("%s: result %08h predicted", cb.str(), cb.exp_result));
    // Posted again to another page.
    cb = mk_cb(0, 2'b01, blk, 0, '0, t, d_x, blk + 1, 2, t);
    cb_and_read(cb, 0);
    req_status(cb, IDN_ST_OK, "copyback posted again");
    blk += 2;
    chk_free("after the failed programs");
  endtask

  task run_order();
    idn_cmd p, e, cb, r[2], cb1, cb2;
    int unsigned t = t_lo;
    int unsigned b0 = blk, b1 = blk + 1, b2 = blk + 2, b3 = blk + 3;
    longint t0, rd2 = -1, pg1 = -1;
    // The destination block b1 holds pages 0 and 1 from earlier programs.
    prog_page(d_x, 2'b01, b1, 0, t);
    prog_page(d_x, 2'b01, b1, 1, t);
    // Posted in one batch on one ring: program of the source page, erase of the destination
    // block, a program of destination page 1, the copyback to destination page 0, reads of
    // destination pages 0 and 1.
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, b0, 0, '0, t);
    env.fw.submit(p, 0, -1, 0);
    e = mk(IDN_OPC_ERASE, d_x, 2'b01, b1, 0);
    env.fw.submit(e, 0, -1, 0);
    p = mk(IDN_OPC_PROGRAM, d_x, 2'b01, b1, 1, '0, t);
    env.fw.submit(p, 0, -1, 0);
    cb = mk_cb(0, 2'b01, b0, 0, '0, t, d_x, b1, 0, t);
    env.fw.submit(cb, 0, -1, 0);
    for (int g = 0; g < 2; g++) begin
      r[g] = mk(IDN_OPC_READ, d_x, 2'b01, b1, g, '0, t);
      env.fw.submit(r[g], 0, -1, 0);
    end
    env.fw.doorbell(0);
    env.fw.wait_idle();
    req_status(cb, IDN_ST_OK, "copyback between a program and reads");
    req_status(r[0], IDN_ST_OK, "read of the copied page");
    // Two copybacks crossing: (0, b2, 0) -> (d_x, b3, 0), then (d_x, b3, 1) -> (0, b2, 1).
    prog_page(0, 2'b01, b2, 0, t);
    prog_page(d_x, 2'b01, b3, 1, t);
    idn_unit_probe::chev.delete();
    t0  = env.evif.ccyc;
    cb1 = mk_cb(0, 2'b01, b2, 0, '0, t, d_x, b3, 0, t);
    env.fw.submit(cb1, 1, -1, 0);
    cb2 = mk_cb(d_x, 2'b01, b3, 1, '0, t, 0, b2, 1, t);
    env.fw.submit(cb2, 1, -1, 0);
    env.fw.doorbell(1);
    env.fw.wait_idle();
    req_status(cb1, IDN_ST_OK, "first crossing copyback");
    req_status(cb2, IDN_ST_OK, "second crossing copyback");
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t x = idn_unit_probe::chev[j];
      if (x.what != 0 || x.cyc < t0) continue;
      if (x.kind == IDN_NOP_READ && (x.tag0 == cb2.tag || x.tag1 == cb2.tag) && rd2 < 0)
        rd2 = x.cyc;
      if (x.kind == IDN_NOP_PROGRAM && (x.tag0 == cb1.tag || x.tag1 == cb1.tag) && pg1 < 0)
        pg1 = x.cyc;
    end
    if (rd2 < 0 || pg1 < 0 || rd2 < pg1)
      idn_env_log::err("test", $sformatf(
                       "second copyback's read at %0d, the first's program at %0d: %s",
                       rd2,
                       pg1,
                       "the read of its block must follow that program"
                       ));
    for (int g = 0; g < 2; g++) begin
      idn_cmd x = mk(IDN_OPC_READ, g ? 0 : d_x, 2'b01, g ? b2 : b3, 0, '0, t);
      do_cmd(x, 2);
      x = mk(IDN_OPC_READ, g ? 0 : d_x, 2'b01, g ? b2 : b3, 1, '0, t);
      do_cmd(x, 2);
    end
    blk += 4;
    chk_free("after the ordered copybacks");
  endtask

  task body();
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    fast_nand();
    case (mode)
      "basic": run_basic();
      "tswitch": run_tswitch();
      "errors": run_errors();
      "2plane": run_2plane();
      "uncorr": run_uncorr();
      "prog_fail": run_prog_fail();
      "order": run_order();
      default: idn_env_log::err("test", $sformatf("unknown mode %s", mode));
    endcase
    idn_env_log::info(
        "test", $sformatf(
        "%0d copybacks checked, %0d destination pages on the die", env.sb.n_cb, env.sb.n_cb_flash));
    if (env.sb.n_cb == 0) idn_env_log::err("test", "no copyback completed");
  endtask
endclass

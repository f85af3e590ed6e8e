// idn_test_retry_faddr: the retry feature address disabled in the middle of a retry
// sequence and enabled again before the command completes (recovery engine chapter, rules:
// the attempt running ends with the outcome the command has; the done request restores
// when the level was changed or the address is enabled; the completion waits for the
// restore exactly when it is asked for). Three cases on die 0, each a read of two sectors
// (sector 3 with t+1 errors that one table entry clears), three attempts allowed:
// clr_ok:   disabled once attempt 2's level (the clearing one) is on the die, enabled again
//           after its sector result: completion OK with two retries (as without the
//           disable), the two levels then RETRY_DEFAULT before the completion.
// clr_fail: disabled once attempt 1's level (not clearing) is on the die, enabled again
//           after its failed result: no further attempt, UNCORR with the failed mask and one
//           retry (the model's prediction with one attempt), the level then RETRY_DEFAULT
//           before the completion.
// clr_first: disabled before the first read's results, enabled again after its failed
//           result while an erase keeps the die busy: no attempt, UNCORR with no retry (the
//           model's prediction with no attempt), no retry level written; a RETRY_DEFAULT
//           written for the command after its completion is an operation of a completed tag
//           on the die (the done request did not ask for a restore) and fails the test.
// After each case the same tag is reused at once for a read of a page whose sector 3 holds
// t+1 errors that only RETRY_DEFAULT clears, retry off: it completes OK, and the level on
// the die at its read command (feature log) is the default. No hang (watchdog), no slot
// leak. AXI ready and valid back-pressure at 70% on every channel.
class idn_test_retry_faddr extends idn_test_base;
  localparam logic [7:0] FADDR = 8'h89;
  localparam logic [31:0] DEFLT = 32'h00C3_0000;
  localparam logic [31:0] SMASK = 32'h0000_000C;
  localparam int unsigned BLK = 80;
  localparam logic [7:0] OP_READ2 = 8'h30;
  int unsigned t;
  int unsigned next_pg = 0;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(70);
    env.set_watchdog(2_000_000);
  endfunction

  function logic [31:0] lvl(int unsigned e);
    return env.regs.get(idn_reg_model::RETRY0 + 16'(4 * (e % 16)));
  endfunction

  // The controller's opcode-table entry only: the die keeps its feature address.
  task faddr_en(bit en);
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RETRY_FADDR), {23'd0, en, FADDR});
  endtask

  task setup();
    faddr_en(1);
    for (int i = 0; i < 16; i++)
      env.regs.write(idn_reg_model::RETRY0 + 16'(4 * i), 32'h5A00_0000 + 32'(i * 32'h0001_0203));
    env.regs.write(idn_reg_model::RETRY_DEFAULT, DEFLT);
    env.sync_ctl();
    foreach (env.refm.die[d]) env.refm.die[d].feat[int'(FADDR)] = DEFLT;
  endtask

  static function bit is_unc(idn_sres_e r);
    return r inside {IDN_SR_UNC_DEG, IDN_SR_UNC_ROOTS, IDN_SR_UNC_CRC, IDN_SR_UNC_ATAG};
  endfunction

  // A programmed page of die 0 whose sector 3 holds t+1 errors cleared at level l.
  task page(logic [31:0] l, output int unsigned pg);
    idn_cmd p;
    pg = next_pg++;
    p  = mk(IDN_OPC_PROGRAM, 0, 2'b01, BLK, pg, '0, t);
    do_cmd(p, 0);
    env.refm.inject_errors(0, 0, BLK, pg, 2, t / 2, t);
    env.refm.inject_errors(0, 0, BLK, pg, 3, t + 1, t, 0, 1, l);
  endtask

  // Expected completion with n attempts (the descriptor keeps its own retry_ctl).
  function void predict_attempts(idn_cmd c, int unsigned n);
    logic [7:0] keep = c.retry_ctl;
    c.retry_ctl = 8'h80 | 8'(n);
    env.refm.predict(c);
    c.retry_ctl = keep;
  endfunction

  // Wait for the feature log of die 0 to show level v after cycle from.
  task wait_level(logic [31:0] v, longint from, output longint at);
    idn_nand_pkg::idn_nand_die x = env.refm.die[0];
    longint lim = env.evif.ccyc + 100_000;
    at = -1;
    while (at < 0) begin
      @(negedge env.evif.clk_core);
      foreach (x.feat_log[j])
      if (x.feat_log[j].cyc > from && x.feat_log[j].addr == FADDR && x.feat_log[j].val == v)
        at = x.feat_log[j].cyc;
      if (env.evif.ccyc > lim) begin
        idn_env_log::err("test", $sformatf("level %08h never written to die 0", v));
        env.finish();
      end
    end
  endtask

  // Wait for a result of sector 3 (dense index) of the tag after cycle from; good: clean or
  // corrected, else uncorrectable.
  task wait_sres(idn_cmd c, longint from, bit good);
    longint lim = env.evif.ccyc + 100_000;
    bit seen = 0;
    while (!seen) begin
      @(negedge env.evif.clk_core);
      foreach (idn_unit_probe::sres[i]) begin
        idn_unit_probe::sres_t s = idn_unit_probe::sres[i];
        if (s.tag == c.tag && s.cyc > from && s.sect == 3 &&
            (good ? (s.res inside {IDN_SR_CLEAN, IDN_SR_CORRECTED}) : is_unc(
                s.res
            )))
          seen = 1;
      end
      if (env.evif.ccyc > lim) begin
        idn_env_log::err("test", $sformatf(
                         "%s: no %s result of sector 3", c.str(), good ? "good" : "failed"));
        env.finish();
      end
    end
  endtask

  // Re-enable; the command must still be running.
  task reenable(idn_cmd c, string cs);
    faddr_en(1);
    if (c.done)
      idn_env_log::err(
          "test", $sformatf(
          "%s: %s: completed before the address was enabled again (test timing)", c.str(), cs));
  endtask

  // Retry-address levels written to die 0 between two cycles (a level twice in a row once).
  function void levels(longint from, longint to, ref logic [31:0] v[$], ref longint cy[$]);
    idn_nand_pkg::idn_nand_die x = env.refm.die[0];
    v.delete();
    cy.delete();
    foreach (x.feat_log[j])
    if (x.feat_log[j].cyc >= from && x.feat_log[j].cyc <= to && x.feat_log[j].addr == FADDR) begin
      if (v.size() != 0 && v[$] == x.feat_log[j].val) continue;
      v.push_back(x.feat_log[j].val);
      cy.push_back(x.feat_log[j].cyc);
    end
  endfunction

  // Levels written for command c: exp before its completion (the last being the default),
  // nothing after it up to the reuse's read command. With opt, a lone RETRY_DEFAULT before
  // the completion is accepted too (a restore the completion waited for).
  function void chk_log(idn_cmd c, logic [31:0] exp[$], longint t_end, string cs, bit opt = 0);
    logic [31:0] v[$], w[$];
    longint cy[$], cw[$];
    levels(c.submit_cyc, c.cpl_cyc, v, cy);
    levels(c.cpl_cyc + 1, t_end, w, cw);
    begin
      string l = "";
      foreach (v[j]) l = {l, $sformatf(" %08h@%0d", v[j], cy[j])};
      idn_env_log::info("test", $sformatf("%s: levels written before the completion:%s", cs, l));
    end
    if (v != exp && !(opt && v.size() == 1 && v[0] == DEFLT)) begin
      string s = "", e = "";
      foreach (v[j]) s = {s, $sformatf(" %08h@%0d", v[j], cy[j])};
      foreach (exp[j]) e = {e, $sformatf(" %08h", exp[j])};
      idn_env_log::err(
          "test", $sformatf(
          "%s: %s: levels written before the completion:%s; expected:%s", c.str(), cs, s, e));
    end
    foreach (w[j])
    idn_env_log::err("test", $sformatf(
                     "%s: %s: level %08h written at cycle %0d, after the completion at %0d",
                     c.str(),
                     cs,
                     w[j],
                     cw[j],
                     c.cpl_cyc
                     ));
  endfunction

  // The same tag at once: a read of a page that reads clean only at the default level.
  task reuse(idn_cmd c, string cs, output longint rd_cyc);
    idn_nand_pkg::idn_nand_die x = env.refm.die[0];
    idn_cmd r;
    int unsigned pg;
    logic [31:0] at_rd = DEFLT;
    pg = next_pg - 1;  // page prepared by the case, cleared at the default
    r  = mk(IDN_OPC_READ, 0, 2'b01, BLK, pg, SMASK, t);
    foreach (env.fw.tag_free[i])
      if (env.fw.tag_free[i] == c.tag) begin
        env.fw.tag_free.delete(i);
        break;
      end
    env.fw.submit(r, 0, c.tag);
    wait_done(r);
    rd_cyc = -1;
    foreach (x.cmd_log[j])
      if (x.cmd_log[j].cyc > r.submit_cyc && x.cmd_log[j].op == OP_READ2) begin
        rd_cyc = x.cmd_log[j].cyc;
        break;
      end
    foreach (x.feat_log[j])
      if (x.feat_log[j].addr == FADDR && x.feat_log[j].cyc < rd_cyc) at_rd = x.feat_log[j].val;
    if (rd_cyc < 0) idn_env_log::err("test", $sformatf("%s: %s: no read command", r.str(), cs));
    else if (at_rd != DEFLT)
      idn_env_log::err("test", $sformatf(
                       "%s: %s: level %08h on the die at the read command (cycle %0d)",
                       r.str(),
                       cs,
                       at_rd,
                       rd_cyc
                       ));
  endtask

  task chk_free(string when);
    env.wait_core(300);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  // clr_ok and clr_fail: first entry f; the disable comes once attempt k's level is on the die.
  task mid(int unsigned f, int unsigned k, string cs);
    idn_cmd r;
    int unsigned pg, pd;
    longint at, dis, rd;
    logic [31:0] exp[$];
    page(lvl(f + 1), pg);  // cleared at attempt 2
    page(DEFLT, pd);  // for the reuse
    r = mk(IDN_OPC_READ, 0, 2'b01, BLK, pg, SMASK, t);
    r.retry_ctl = 8'h83;
    r.retry_first = 8'(f);
    env.fw.submit(r, 0);
    if (k == 1) predict_attempts(r, 1);
    wait_level(lvl(f + k - 1), r.submit_cyc, at);
    faddr_en(0);
    dis = env.evif.ccyc;
    wait_sres(r, dis, k == 2);
    reenable(r, cs);
    wait_done(r);
    idn_env_log::info("test", $sformatf(
                      "%s: level at %0d, disabled at %0d, completion %0d status %0d retries %0d",
                      cs,
                      at,
                      dis,
                      r.cpl_cyc,
                      r.cpl[1],
                      r.cpl[3]
                      ));
    for (int unsigned a = 0; a < k; a++) exp.push_back(lvl(f + a));
    exp.push_back(DEFLT);
    reuse(r, cs, rd);
    chk_log(r, exp, rd, cs);
  endtask

  task first();
    idn_cmd r, e;
    int unsigned pg, pd;
    longint dis, rd;
    logic [31:0] exp[$];
    string cs = "clr_first";
    idn_unit_probe::sres_t q[$];
    page(lvl(9), pg);  // cleared at attempt 1
    page(DEFLT, pd);
    r = mk(IDN_OPC_READ, 0, 2'b01, BLK, pg, SMASK, t);
    r.retry_ctl = 8'h83;
    r.retry_first = 8'd9;
    env.fw.submit(r, 0);
    predict_attempts(r, 0);
    faddr_en(0);
    dis = env.evif.ccyc;
    // An erase of another block of the die keeps it busy when the done request arrives.
    e   = mk(IDN_OPC_ERASE, 0, 2'b01, BLK + 1, 0);
    env.fw.submit(e, 1);
    wait_sres(r, r.submit_cyc, 0);
    reenable(r, cs);
    idn_unit_probe::results(r.tag, r.submit_cyc, dis, q);
    if (q.size() != 0)
      idn_env_log::err("test", $sformatf("%s: a sector result came before the disable", cs));
    wait_done(r);
    wait_done(e);
    idn_env_log::info("test", $sformatf(
                      "%s: disabled at %0d, completion %0d status %0d retries %0d",
                      cs,
                      dis,
                      r.cpl_cyc,
                      r.cpl[1],
                      r.cpl[3]
                      ));
    reuse(r, cs, rd);
    chk_log(r, exp, rd, cs, 1);
  endtask

  task body();
    t = CFG.T_MIN + 1;
    fast_nand();
    setup();
    mid(1, 2, "clr_ok");
    chk_free("after clr_ok");
    mid(4, 1, "clr_fail");
    chk_free("after clr_fail");
    first();
    chk_free("at the end");
  endtask
endclass

// idn_test_retry_many: read retries on several dies at once. The retry feature address is
// enabled, the sixteen table entries hold distinct levels and RETRY_DEFAULT a level of its
// own. Die 0 (array time 4,000 cycles) gets three reads of three blocks queued behind an
// erase, so that all three hold slots when the die becomes free and all fail their first
// attempt before die 0's first retry starts; each has a sector of t+1 errors that its second
// attempt's entry clears. Three other dies (one on die 0's channel, two on another channel)
// get a read each whose failing sector the first attempt clears, submitted with die 0's
// reads (wave 1) and again once die 0's three reads have failed (wave 2). Every read selects
// two sectors of plane 0, the failing one last, so its result ends the attempt. Checked:
// the model's status, masks, retries and data; per die the feature log holds each
// command's levels in order and RETRY_DEFAULT after its last level and before its
// completion, the die ends at the default; no slot leaks.
// Measured per other die and wave, printed and bounded: the cycles from the first failed
// result to the first retry set features on the die, and from the clearing result to the
// restore (RETRY_DEFAULT). Bound: the recovery engine's decision, retry FIFO and the
// command-store lookups of every request outstanding (at most 10 in the test, a few cycles
// each: 160 cycles), builder, output register and the set features' command, address and
// data cycles (96), plus two bus jobs of other dies of the channel (round-robin builder,
// one operation in the output register), each the longer of a two-sector data output
// (2 A(t) / PHY_BEATS + 64 for T_RR, T_CS, T_CH) and a retry read's set features held for
// T_FEAT (+ 64). A wait behind one of die 0's attempts costs more than its 4,000 cycles.
class idn_test_retry_many extends idn_test_base;
  localparam logic [7:0] FADDR = 8'h89;
  localparam logic [31:0] DEFLT = 32'h00C3_0000;
  localparam logic [31:0] SMASK = 32'h0000_000C;  // sectors 2 and 3 of plane 0
  localparam int unsigned BLK = 70;
  localparam int unsigned FAIL_SECT = 3;
  localparam logic [7:0] OP_ERASE2 = 8'hD0;
  int unsigned t;
  int unsigned others[3];
  idn_cmd rd0[3];  // die 0
  idn_cmd rdo[2][3];  // wave, other die

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(3_000_000);
  endfunction

  function logic [31:0] lvl(int unsigned e);
    return env.regs.get(idn_reg_model::RETRY0 + 16'(4 * (e % 16)));
  endfunction

  task setup();
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RETRY_FADDR), {23'd0, 1'b1, FADDR});
    for (int i = 0; i < 16; i++)
      env.regs.write(idn_reg_model::RETRY0 + 16'(4 * i), 32'h5A00_0000 + 32'(i * 32'h0001_0203));
    env.regs.write(idn_reg_model::RETRY_DEFAULT, DEFLT);
    env.sync_ctl();
    foreach (env.refm.die[d]) env.refm.die[d].feat[int'(FADDR)] = DEFLT;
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

  static function bit is_unc(idn_sres_e r);
    return r inside {IDN_SR_UNC_DEG, IDN_SR_UNC_ROOTS, IDN_SR_UNC_CRC, IDN_SR_UNC_ATAG};
  endfunction

  // Read of block b page pg of die d: sector 2 with t/2 errors, sector 3 with t+1 errors that entry
  // clr clears; n attempts from entry first.
  function idn_cmd mk_rd(int unsigned d, int unsigned b, int unsigned pg, int unsigned first,
                         int unsigned clr, int unsigned n);
    idn_cmd r;
    env.refm.inject_errors(d, 0, b, pg, 2, t / 2, t);
    env.refm.inject_errors(d, 0, b, pg, FAIL_SECT, t + 1, t, 0, 1, lvl(clr));
    r = mk(IDN_OPC_READ, d, 2'b01, b, pg, SMASK, t);
    r.retry_ctl = 8'h80 | 8'(n);
    r.retry_first = 8'(first);
    return r;
  endfunction

  // First failed sector result of the commands between their submission and completion.
  function longint first_fail(idn_cmd cs[$]);
    longint best = -1;
    foreach (cs[k])
    foreach (idn_unit_probe::sres[i]) begin
      idn_unit_probe::sres_t s = idn_unit_probe::sres[i];
      if (s.tag == cs[k].tag && s.cyc >= cs[k].submit_cyc && (!cs[k].done || s.cyc <= cs[k].cpl_cyc)
          && is_unc(
              s.res
          ) && (best < 0 || s.cyc < best))
        best = s.cyc;
    end
    return best;
  endfunction

  // The good result of the failing sector (the clearing attempt's) of command c (-1: none).
  function longint clear_res(idn_cmd c);
    foreach (idn_unit_probe::sres[i]) begin
      idn_unit_probe::sres_t s = idn_unit_probe::sres[i];
      if (s.tag == c.tag && s.cyc >= c.submit_cyc && s.cyc <= c.cpl_cyc && s.sect == FAIL_SECT &&
          s.res inside {IDN_SR_CLEAN, IDN_SR_CORRECTED})
        return s.cyc;
    end
    return -1;
  endfunction

  // First RETRY_DEFAULT written to die d after cycle from (-1: none).
  function longint first_deflt(int unsigned d, longint from);
    idn_nand_pkg::idn_nand_die x = env.refm.die[d];
    foreach (x.feat_log[j])
    if (x.feat_log[j].cyc > from && x.feat_log[j].addr == FADDR && x.feat_log[j].val == DEFLT)
      return x.feat_log[j].cyc;
    return -1;
  endfunction

  // First retry level (not the default) written to die d after cycle from (-1: none).
  function longint first_set(int unsigned d, longint from);
    idn_nand_pkg::idn_nand_die x = env.refm.die[d];
    foreach (x.feat_log[j])
    if (x.feat_log[j].cyc > from && x.feat_log[j].addr == FADDR && x.feat_log[j].val != DEFLT)
      return x.feat_log[j].cyc;
    return -1;
  endfunction

  // Feature log of die d since cycle t0 against its commands: each command's levels (the
  // model's attempts from its first entry) in order, the default after its last level and
  // before its completion, no other level, the default last.
  function void chk_log(int unsigned d, idn_cmd cs[$], longint t0);
    idn_nand_pkg::idn_nand_die x = env.refm.die[d];
    logic [31:0] gv[$];
    longint gc[$];
    int unsigned n_lv = 0, n_exp = 0;
    foreach (x.feat_log[j])
    if (x.feat_log[j].cyc >= t0 && x.feat_log[j].addr == FADDR) begin
      // The same level twice in a row is one step (sequencer chapter, choices).
      if (gv.size() != 0 && gv[$] == x.feat_log[j].val) continue;
      gv.push_back(x.feat_log[j].val);
      gc.push_back(x.feat_log[j].cyc);
      if (x.feat_log[j].val != DEFLT) n_lv++;
    end
    begin
      string l = "";
      foreach (gv[j]) l = {l, $sformatf(" %08h@%0d", gv[j], gc[j])};
      idn_env_log::info("test", $sformatf("die %0d feature log:%s", d, l));
    end
    foreach (cs[k])
    idn_env_log::info("test", $sformatf(
                      "%s: first entry %0d, submitted %0d, completed %0d, retries %0d",
                      cs[k].str(),
                      cs[k].retry_first,
                      cs[k].submit_cyc,
                      cs[k].cpl_cyc,
                      cs[k].exp_retries
                      ));
    foreach (cs[k]) begin
      idn_cmd c = cs[k];
      int p = 0;
      longint last = -1;
      bit restored = 0;
      n_exp += c.exp_retries;
      for (int unsigned a = 0; a < c.exp_retries; a++) begin
        logic [31:0] v = lvl(c.retry_first + a);
        while (p < gv.size() && gv[p] != v) p++;
        if (p == gv.size()) begin
          idn_env_log::err("test", $sformatf(
                           "%s: attempt %0d level %08h not in the feature log of die %0d in order",
                           c.str(),
                           a + 1,
                           v,
                           d
                           ));
          break;
        end
        last = gc[p];
        p++;
      end
      if (c.exp_retries == 0) continue;
      foreach (gv[j]) if (gv[j] == DEFLT && gc[j] > last && gc[j] <= c.cpl_cyc) restored = 1;
      if (!restored)
        idn_env_log::err("test", $sformatf(
                         "%s: no RETRY_DEFAULT written between its last level (cycle %0d) and %s",
                         c.str(),
                         last,
                         $sformatf(
                             "its completion (cycle %0d)", c.cpl_cyc
                         )
                         ));
    end
    if (n_lv != n_exp)
      idn_env_log::err(
          "test", $sformatf(
          "die %0d: %0d retry levels written, the commands' attempts are %0d", d, n_lv, n_exp));
    if (gv.size() != 0 && gv[$] != DEFLT)
      idn_env_log::err("test", $sformatf("die %0d: last level written %08h", d, gv[$]));
    if (x.read_level() != DEFLT)
      idn_env_log::err("test", $sformatf("die %0d: read level %08h at the end", d, x.read_level()));
  endfunction

  task chk_free(string when);
    env.wait_core(300);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  task body();
    idn_cmd c;
    longint w_start[2];
    longint bound, dout, t_feat;
    int unsigned n_fail;
    longint t_lim;
    t = CFG.T_MIN + 1;
    fast_nand();
    setup();
    env.refm.die[0].t_r = 4000;
    if (DPC > 1) others = '{1, DPC % NUM_DIES, (DPC + 1) % NUM_DIES};
    else others = '{1, 2, 3};
    t_feat = longint'(env.regs.get(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_FEAT)) & 32'hFFFF);
    dout   = 2 * idn_area_bytes(CFG, t) / CFG.PHY_BEATS + 64;
    bound  = 160 + 96 + 2 * ((dout > t_feat + 64) ? dout : t_feat + 64);
    // Pages: three on die 0 (three blocks: reads of one block run one after the other, so
    // that they could not all hold slots at once), two on each other die.
    for (int k = 0; k < 3; k++) env.fw.submit(mk(IDN_OPC_PROGRAM, 0, 2'b01, BLK + k, 0, '0, t), k);
    foreach (others[j])
      for (int w = 0; w < 2; w++)
        env.fw.submit(mk(IDN_OPC_PROGRAM, others[j], 2'b01, BLK, w, '0, t), 3);
    env.fw.wait_idle();
    // Die 0: entries 0/1, 3/4, 6/7 (cleared at attempt 2). Others: entry 9 + 2j + w.
    for (int k = 0; k < 3; k++) rd0[k] = mk_rd(0, BLK + k, 0, 3 * k, 3 * k + 1, 3);
    foreach (others[j])
      for (int w = 0; w < 2; w++)
        rdo[w][j] = mk_rd(others[j], BLK, w, 9 + 2 * j + w, 9 + 2 * j + w, 2);
    idn_unit_probe::sres.delete();
    w_start[0] = env.evif.ccyc;
    // Die 0's reads queue behind an erase of the die, so that all three hold slots when the
    // die becomes free and run one after the other (as a cache read chain when the scheduler
    // forms one): their first attempts all fail before die 0's first retry can start.
    c = mk(IDN_OPC_ERASE, 0, 2'b01, BLK + 3, 0);
    env.fw.submit(c, 0);
    wait_op(0, OP_ERASE2, w_start[0]);
    for (int k = 0; k < 3; k++) env.fw.submit(rd0[k], k);
    foreach (others[j]) env.fw.submit(rdo[0][j], 3);
    // Wave 2 once die 0's three reads have failed their first attempt.
    t_lim = env.evif.ccyc + 200_000;
    do begin
      @(negedge env.evif.clk_core);
      n_fail = 0;
      foreach (rd0[k]) begin
        bit f = 0;
        foreach (idn_unit_probe::sres[i])
        if (idn_unit_probe::sres[i].tag == rd0[k].tag && is_unc(idn_unit_probe::sres[i].res)) f = 1;
        n_fail += f;
      end
      if (env.evif.ccyc > t_lim) begin
        idn_env_log::err("test", "die 0's three reads did not fail within 200,000 cycles");
        env.finish();
      end
    end while (n_fail < 3);
    w_start[1] = env.evif.ccyc;
    idn_env_log::info("test", $sformatf("wave 1 at %0d, wave 2 at %0d", w_start[0], w_start[1]));
    foreach (others[j]) env.fw.submit(rdo[1][j], 3);
    env.fw.wait_idle();
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.ch == 0 && (e.what == 0 || e.what == 3))
        idn_env_log::dbg("test", $sformatf(
                         "channel 0 die %0d: op %0d tags %0d/%0d cache %0b %s at %0d",
                         e.ldie,
                         e.kind,
                         e.tag0,
                         e.tag1,
                         e.cache,
                         (e.what == 0) ? "taken" : "offered",
                         e.cyc
                         ));
    end
    // Time from each die's first failed result to its first retry set features.
    begin
      idn_cmd cs[$];
      longint f, s;
      foreach (rd0[k]) cs.push_back(rd0[k]);
      f = first_fail(cs);
      s = first_set(0, f);
      idn_env_log::info(
          "test", $sformatf(
          "die 0: first failed result %0d, first retry set features %0d: %0d cycles", f, s, s - f));
    end
    for (int w = 0; w < 2; w++)
      foreach (others[j]) begin
        int unsigned d = others[j];
        idn_cmd cs[$];
        longint f, s;
        cs.push_back(rdo[w][j]);
        f = first_fail(cs);
        s = (f < 0) ? -1 : first_set(d, f);
        idn_env_log::info("test", $sformatf(
                          "die %0d wave %0d: first failed result %0d, %s %0d: %s",
                          d,
                          w + 1,
                          f,
                          "first retry set features",
                          s,
                          $sformatf(
                              "%0d cycles (bound %0d)", s - f, bound
                          )
                          ));
        // The end of the sequence: the clearing attempt's result to the restore.
        begin
          longint g = clear_res(rdo[w][j]);
          longint r = (g < 0) ? -1 : first_deflt(d, g);
          idn_env_log::info("test", $sformatf(
                            "die %0d wave %0d: clearing result %0d, restore %0d: %0d cycles",
                            d,
                            w + 1,
                            g,
                            r,
                            r - g
                            ));
          if (g < 0 || r < 0)
            idn_env_log::err("test", $sformatf(
                             "die %0d wave %0d: no clearing result or no restore", d, w + 1));
          else if (r - g > bound)
            idn_env_log::err("test", $sformatf(
                             "die %0d wave %0d: restore %0d cycles after the clearing result, %s",
                             d,
                             w + 1,
                             r - g,
                             $sformatf(
                                 "bound %0d (held behind die 0)", bound
                             )
                             ));
        end
        if (f < 0 || s < 0)
          idn_env_log::err("test", $sformatf(
                           "die %0d wave %0d: no failed result or no retry", d, w + 1));
        else if (s - f > bound)
          idn_env_log::err("test", $sformatf(
                           "die %0d wave %0d: retry set features %0d cycles after the failed %s",
                           d,
                           w + 1,
                           s - f,
                           $sformatf(
                               "result, bound %0d (held behind die 0's retries)", bound
                           )
                           ));
      end
    begin
      idn_cmd cs[$];
      foreach (rd0[k]) cs.push_back(rd0[k]);
      chk_log(0, cs, w_start[0]);
      foreach (others[j]) begin
        cs.delete();
        cs.push_back(rdo[0][j]);
        cs.push_back(rdo[1][j]);
        chk_log(others[j], cs, w_start[0]);
      end
    end
    chk_free("after the retries");
    // Ordinary reads afterwards run at the default level on every die used.
    c = mk(IDN_OPC_READ, 0, 2'b01, BLK, 0, 32'h0000_0003, t);
    do_cmd(c, 0);
    foreach (others[j]) begin
      c = mk(IDN_OPC_READ, others[j], 2'b01, BLK, 0, 32'h0000_0003, t);
      do_cmd(c, 1);
    end
    chk_free("at the end");
  endtask
endclass

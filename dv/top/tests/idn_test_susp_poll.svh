// idn_test_susp_poll: R/B#-to-poll time of a die whose suspend waits for the bus (sequencer
// chapter, R/B#-to-poll time: a busy period that ends during another die's data output is
// polled below T_s + POLL_INT + 4; Events: a die whose synchronized R/B# is high has finished
// or is about to be polled). Input: CTRL.SUSP_EN, SUSPEND 61h and RESUME D1h, minimum run 100,
// T_WB 40, POLL_INT at reset, R/B# falling exactly T_WB after a busy command; channel 0, tR
// 100, tPROG 400, tBERS 400. +mode=prog: per round k die 1 gets a two-plane full-page read
// (POLL_FIRST_R 100 + 50 k) and die 0 a one-sector program, posted together; +mode=erase: an
// erase of die 0 instead, posted ELAG cycles after the read; once die 0's 80h (60h) is on its
// bus a one-sector read of die 0 is posted, so its suspend becomes due while die 1's output
// holds the bus. +mode=din: die 1 gets a two-plane full-page program and die 0 a program (or
// an erase, +d0_erase) posted OFF cycles later (swept), each round once with CTRL.SUSP_EN
// clear (reference) and once set. Check: every poll of die 0 after an R/B# rise during die 1's
// output below the bound (PHY model plat records, T_s measured on the bus as in
// idn_test_poll_lat); din: die 1's 10h to die 0's first status command with suspend no later
// than without; every 61h with R/B# low or risen at most 5 cycles before (idn_test_susp_rb);
// at least one round reaches the case (a SUSPEND of die 0 taken by channel 0 before the rise,
// no 61h between, the rise during die 1's output or data input), else the test fails; every
// command completes OK with its data, the programs checked on the die.
class idn_test_susp_poll extends idn_test_base;
  localparam logic [7:0] OP_SUSP_R = 8'h61;
  localparam logic [7:0] OP_RES_R = 8'hD1;
  localparam logic [7:0] OP_PROG1 = 8'h80;
  localparam logic [7:0] OP_PROG2 = 8'h10;
  localparam logic [7:0] OP_ERASE1 = 8'h60;
  localparam logic [7:0] OP_ERASE2 = 8'hD0;
  localparam int unsigned MIN_RUN_R = 100;
  localparam int unsigned T_WB = 40;
  localparam int unsigned WIN = 5;  // 61h after an R/B# rise: as idn_test_susp_rb allows
  localparam longint RB_SYNC = 4;  // R/B# pin to die context (sequencer chapter)
  localparam int unsigned PF_R0 = 100;  // POLL_FIRST_R of round 0
  localparam int unsigned PF_R_STEP = 50;  // and its step per round
  // Boot: t = 8 (T_MAX), the 134-cycle sector of the sequencer chapter's nominal bound;
  // datacenter: a small t as in idn_test_susp_rb (a 16 KiB page output is long enough).
  localparam int unsigned TT = (CFG.T_MAX > 8) ? 5 : CFG.T_MAX;
  localparam int unsigned BLK_1 = 568;  // die 1's two-plane page (read forms)
  localparam int unsigned BLK_0 = 565;  // die 0's page read
  localparam int unsigned BLK_W = 580;  // die 0's programs and erases, one block per pass
  localparam int unsigned BLK_P1 = 600;  // die 1's programs (din), one block per pass
  localparam int unsigned ELAG = 700;  // erase form: the erase's posting after the read
  localparam logic [31:0] SMASK1 = 32'h0000_0001;
  string mode;
  bit d0_erase;
  int unsigned elag;
  longint rise_q[$], fall_q[$];
  int unsigned n_round, n_hit, n_poll, n_over, n_viol, n_susp, n_cmp, n_worse;
  longint worst;

  function new(idn_env env);
    super.new(env);
  endfunction

  // Measured runs: boot about 44,000 core cycles (din, two passes per round: 101,000),
  // datacenter about 122,000 (din 241,000); the limits leave four and six times the din runs.
  virtual function void configure();
    env.set_watchdog((NUM_DIES > 8) ? 1_500_000 : 400_000);
  endfunction

  // R/B# edges of die 0 of channel 0 as the PHY model records them (its core cycles).
  task rb_mon();
    longint lr = env.phy[0].rb_rise_c[0];
    longint lf = env.phy[0].rb_fall_c[0];
    forever begin
      @(negedge env.evif.clk_core);
      if (env.phy[0].rb_rise_c[0] != lr) begin
        lr = env.phy[0].rb_rise_c[0];
        rise_q.push_back(lr);
      end
      if (env.phy[0].rb_fall_c[0] != lf) begin
        lf = env.phy[0].rb_fall_c[0];
        fall_q.push_back(lf);
      end
    end
  endtask

  // First edge after cycle c (-1: none).
  function longint first_gt(const ref longint q[$], longint c);
    foreach (q[i]) if (q[i] > c) return q[i];
    return -1;
  endfunction

  // First SUSPEND of die 0 taken by channel 0 after cycle c (probe what 0), -1 when none.
  function longint susp_taken(longint c);
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.what == 0 && e.ch == 0 && e.ldie == 0 && e.kind == int'(IDN_NOP_SUSPEND) && e.cyc > c)
        return e.cyc;
    end
    return -1;
  endfunction

  // First status command (70h or 78h) to die 0 after cycle c, -1 when none.
  function longint first_stat(longint c);
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    foreach (d0.cmd_log[j])
    if (d0.cmd_log[j].cyc > c && env.phy[0].is_status(d0.cmd_log[j].op)) return d0.cmd_log[j].cyc;
    return -1;
  endfunction

  // Every 61h to die 0 after cycle c: R/B# low, or risen at most WIN cycles before.
  function void chk_61h(int unsigned k, longint c0);
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    foreach (d0.cmd_log[j]) begin
      longint c, lr, lf;
      if (d0.cmd_log[j].cyc <= c0 || d0.cmd_log[j].op != OP_SUSP_R) continue;
      c  = d0.cmd_log[j].cyc;
      lr = idn_nand_ops::last_le(rise_q, c);
      lf = idn_nand_ops::last_le(fall_q, c);
      n_susp++;
      if (lr > lf && c - lr > WIN) begin
        n_viol++;
        idn_env_log::err("test", $sformatf(
                         "round %0d: %02Xh to die 0 at %0d, %0d cycles after its R/B# rose (%0d)",
                         k,
                         OP_SUSP_R,
                         c,
                         c - lr,
                         lr
                         ));
      end else begin
        idn_env_log::info("test", $sformatf(
                          "round %0d: %02Xh to die 0 at %0d, R/B# %s",
                          k,
                          OP_SUSP_R,
                          c,
                          lr > lf ? $sformatf(
                              "high for %0d cycles", c - lr
                          ) : $sformatf(
                              "low since %0d", lf
                          )
                          ));
      end
    end
  endfunction

  task set_susp_en(bit en);
    logic [31:0] v = env.regs.get(idn_reg_model::CTRL);
    v[idn_reg_model::CTRL_SUSP_EN] = en;
    env.regs.write(idn_reg_model::CTRL, v);
  endtask

  // One round of the read forms: die 1's two-plane read and die 0's program or erase, then
  // the read of die 0 once die 0's command is on its bus.
  task round_rd(int unsigned k);
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    idn_pkg::idn_ctl_t ctl;
    idn_cmd r1, w0, r0;
    longint t0, t_op, t_susp, s_first = -1, s_last = -1;
    bit erase = (mode == "erase");
    logic [7:0] op_start = erase ? OP_ERASE1 : OP_PROG1;
    int unsigned pf_r = PF_R0 + k * PF_R_STEP;
    int unsigned np0 = env.phy[0].plat.size();
    int unsigned ns0 = env.phy[0].slog.size();
    int unsigned sec_cyc = (idn_area_bytes(CFG, TT) + CFG.PHY_BEATS - 1) / CFG.PHY_BEATS;
    bit hit = 0, seen = 0;
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_R), pf_r);
    env.sync_ctl();
    ctl = env.phy[0].ctl;
    t0  = env.evif.ccyc;
    r1  = mk(IDN_OPC_READ, 1, 2'b11, BLK_1, 0, '0, TT);
    env.fw.submit(r1, 1);
    // An erase reserves no slots and needs no data, so posted with the read it can reach the
    // bus first; idn_test_susp_rb posts it 2 * (2 * SPP + 1) cycles after the read. That is not
    // enough here: its D0h then comes right behind die 1's read start, and its suspend is taken
    // and sent with R/B# low before die 1's output begins (10 of 10 rounds in a boot run at
    // that offset), whereas a program reaches its 10h only after its data fetch, encode and
    // data input. So the erase is posted ELAG cycles after the read (default 700, which
    // includes that margin): die 1's read start is on the bus about 180 cycles after its
    // posting (boot) and its output POLL_FIRST_R later, so the erase comes during die 1's
    // output (a short start inserted at a sector boundary, sequencer chapter, Jobs between
    // data output sectors) or shortly before it.
    if (erase) begin
      env.wait_core(elag);
      w0 = mk(IDN_OPC_ERASE, 0, 2'b01, BLK_W + k, 0, '0, TT);
    end else w0 = mk(IDN_OPC_PROGRAM, 0, 2'b01, BLK_W + k, 0, SMASK1, TT);
    env.fw.submit(w0, 2);
    idn_nand_ops::wait_op(env, d0, op_start, t0, 100000, t_op);
    if (t_op < 0) begin
      idn_env_log::err("test", $sformatf("round %0d: no %02Xh on die 0", k, op_start));
      return;
    end
    r0 = mk(IDN_OPC_READ, 0, 2'b01, BLK_0, 0, SMASK1, TT);
    env.fw.submit(r0, 3);
    wait_done(r1);
    wait_done(w0);
    wait_done(r0);
    env.wait_core(200);
    n_round++;
    t_susp = susp_taken(t0);
    idn_env_log::info("test", $sformatf(
                      "round %0d from %0d: die 1 30h %0d; die 0 %02Xh %0d, %02Xh %0d, 61h %0d",
                      k,
                      t0,
                      idn_nand_ops::first_op(
                          env.phy[0].die[1], 8'h30, t0
                      ),
                      op_start,
                      t_op,
                      erase ? OP_ERASE2 : OP_PROG2,
                      idn_nand_ops::first_op(
                          d0, erase ? OP_ERASE2 : OP_PROG2, t0
                      ),
                      idn_nand_ops::first_op(
                          d0, OP_SUSP_R, t0
                      )
                      ));
    for (int i = ns0; i < env.phy[0].slog.size(); i++) begin
      if (env.phy[0].slog[i].die != 1) continue;
      if (s_first < 0) s_first = env.phy[0].slog[i].first;
      s_last = env.phy[0].slog[i].last;
    end
    // Every poll of die 0 after an R/B# rise during die 1's output, in idn_test_poll_lat's
    // form: from R/B# high (or the die's first check when later) to the status command,
    // below the measured sector in progress at R/B# + 4 (the next one when that falls between
    // two) + POLL_INT + 4.
    for (int i = np0; i < env.phy[0].plat.size(); i++) begin
      longint rise = env.phy[0].plat[i].rise;
      longint poll = env.phy[0].plat[i].poll;
      longint busy = env.phy[0].plat[i].busy;
      logic [7:0] conf = env.phy[0].plat[i].conf;
      longint ready, lat, t_sect, bound, sc_first, sc_last;
      // The end of the program's or erase's busy period (not that of die 0's read).
      bit op_end = (conf == OP_PROG2 || conf == OP_ERASE2);
      bit case_r;
      if (env.phy[0].plat[i].die != 0 || env.phy[0].plat[i].xdie != 1 || !env.phy[0].plat[i].during)
        continue;
      if (op_end) seen = 1;
      case_r = op_end && t_susp >= 0 && t_susp < rise &&
          idn_nand_ops::n_op(d0, OP_SUSP_R, t_susp, rise) == 0;
      if (case_r) hit = 1;
      if (!env.phy[0].plat[i].polled) begin
        if (op_end)
          idn_env_log::info("test", $sformatf(
                            "round %0d: die 0 R/B# %0d during die 1's output, next event %0d %s",
                            k,
                            rise,
                            poll,
                            "is no status command (not a poll)"
                            ));
        continue;
      end
      ready = rise - busy + idn_nand_ops::first_delay(ctl, conf);
      if (ready < rise) ready = rise;
      lat = poll - ready;
      t_sect = longint'(sec_cyc);
      if (env.phy[0].sect_at(1, ready + RB_SYNC, sc_first, sc_last) && sc_last <= poll)
        t_sect = sc_last - sc_first + 1;
      bound = t_sect + longint'(ctl.tim[IDN_TIM_POLL_I]) + RB_SYNC;
      n_poll++;
      if (lat > worst) worst = lat;
      idn_env_log::info("test", $sformatf(
                        "round %0d (%s, POLL_FIRST_R %0d): %s %0d, die 0 R/B# %0d, %s %0d..%0d, %s",
                        k,
                        mode,
                        pf_r,
                        "suspend taken",
                        t_susp,
                        rise,
                        "die 1 output",
                        s_first,
                        s_last,
                        $sformatf(
                            "first status %0d: %0d cycles, bound %0d (sector %0d)%s",
                            poll,
                            lat,
                            bound,
                            t_sect,
                            case_r ? ", case" : ""
                        )
                        ));
      if (lat >= bound) begin
        n_over++;
        idn_env_log::err("test", $sformatf(
                         "round %0d: die 0 (%02Xh, R/B# %0d) polled %0d cycles after, bound %0d",
                         k,
                         conf,
                         rise,
                         lat,
                         bound
                         ));
      end
    end
    if (!seen)
      idn_env_log::info("test", $sformatf(
                        "round %0d (%s, POLL_FIRST_R %0d): suspend taken %0d, %s %0d..%0d, %s",
                        k,
                        mode,
                        pf_r,
                        t_susp,
                        "die 1 output",
                        s_first,
                        s_last,
                        $sformatf(
                            "die 0 R/B# %0d (not during it), first status %0d",
                            first_gt(
                                rise_q, t_op
                            ),
                            first_stat(
                                first_gt(rise_q, t_op)
                            )
                        )
                        ));
    if (hit) n_hit++;
    chk_61h(k, t0);
  endtask

  // One pass of the din form: die 1's two-plane full-page program, die 0's one-sector program
  // (+d0_erase: an erase) OFF cycles later, the read of die 0 once die 0's 80h (60h) is on its
  // bus. Die 1's page takes longer to fetch and encode than die 0's sector, so it is posted
  // first; the case needs its data input to start between die 0's confirm and the take of die
  // 0's suspend. In boot a program of die 0 and die 1's page cannot hold their slots at once
  // (PROG_QUOTA is at most one two-plane page there, registers chapter): die 1's page is
  // reserved only once die 0's sector has left the buffer and then needs about 2,500 cycles
  // before its data input (a boot run with a program of die 0), beyond tPROG; so the boot
  // form gives die 0 an erase.
  // Returns die 1's last confirm (10h), die 0's R/B# rise after its confirm, die 0's first
  // status command after that, the SUSPEND take (-1: none) and whether the rise fell during
  // die 1's data input (its first 80h to its 10h).
  task pass_din(int unsigned k, int unsigned pg, int unsigned off, output longint cf1,
                output longint rise, output longint stat, output longint t_susp, output bit during);
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    idn_nand_pkg::idn_nand_die d1 = env.phy[0].die[1];
    idn_cmd w1, w0, r0;
    longint t0, t_op, c0, t80_1;
    cf1 = -1;
    rise = -1;
    stat = -1;
    t_susp = -1;
    during = 0;
    t0 = env.evif.ccyc;
    if (d0_erase) w0 = mk(IDN_OPC_ERASE, 0, 2'b01, BLK_W + 2 * k + pg, 0, '0, TT);
    else w0 = mk(IDN_OPC_PROGRAM, 0, 2'b01, BLK_W + 2 * k + pg, 0, SMASK1, TT);
    w1 = mk(IDN_OPC_PROGRAM, 1, 2'b11, BLK_P1 + 2 * k + pg, 0, '0, TT);
    env.fw.submit(w1, 1);
    if (off != 0) env.wait_core(off);
    env.fw.submit(w0, 2);
    idn_nand_ops::wait_op(env, d0, d0_erase ? OP_ERASE1 : OP_PROG1, t0, 100000, t_op);
    if (t_op < 0) begin
      idn_env_log::err("test", $sformatf("round %0d: no command on die 0", k));
      return;
    end
    r0 = mk(IDN_OPC_READ, 0, 2'b01, BLK_0, 0, SMASK1, TT);
    env.fw.submit(r0, 3);
    wait_done(w1);
    wait_done(w0);
    wait_done(r0);
    env.wait_core(200);
    t80_1 = idn_nand_ops::first_op(d1, OP_PROG1, t0);
    cf1 = idn_nand_ops::first_op(d1, OP_PROG2, t80_1);
    c0 = idn_nand_ops::first_op(d0, d0_erase ? OP_ERASE2 : OP_PROG2, t_op);
    rise = first_gt(rise_q, c0);
    stat = first_stat(rise);
    t_susp = susp_taken(t0);
    during = t80_1 >= 0 && rise > t80_1 && rise <= cf1;
    idn_env_log::info("test", $sformatf(
                      "round %0d (din, t0 %0d off %0d, SUSP_EN %0d): die 0 conf %0d, R/B# %0d; %s",
                      k,
                      t0,
                      off,
                      env.regs.get(
                          idn_reg_model::CTRL
                      ) >> idn_reg_model::CTRL_SUSP_EN & 1,
                      c0,
                      rise,
                      $sformatf(
                          "die 1 80h %0d, 10h %0d; suspend taken %0d, first status %0d (10h + %0d)",
                          t80_1,
                          cf1,
                          t_susp,
                          stat,
                          stat - cf1
                      )
                      ));
  endtask

  // One round of the din form: the reference pass without suspend, then the pass with it.
  // Polls are not inserted into a program's data input (sequencer chapter, Jobs between data
  // output sectors), so die 0 can be polled only after die 1's data input; the rule checked is
  // that suspend does not make it wait longer (requirements: reads get priority with program
  // and erase suspend): from die 1's 10h to die 0's first status command, with suspend no
  // later than without. A round that reaches the case with suspend but whose reference pass
  // did not have die 0's R/B# rise during die 1's data input cannot be compared and fails.
  task round_din(int unsigned k, int unsigned off);
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    longint cf1[2], rise[2], stat[2], t_susp[2];
    bit during[2];
    longint t0;
    for (int s = 0; s < 2; s++) begin
      set_susp_en(s);
      env.sync_ctl();
      t0 = env.evif.ccyc;
      pass_din(k, s, off, cf1[s], rise[s], stat[s], t_susp[s], during[s]);
      chk_61h(k, t0);
    end
    n_round++;
    if (during[1] && t_susp[1] >= 0 && t_susp[1] < rise[1] && idn_nand_ops::n_op(
            d0, OP_SUSP_R, t_susp[1], rise[1]
        ) == 0) begin
      n_hit++;
      if (!during[0]) begin
        idn_env_log::err("test", $sformatf(
                         "round %0d: case reached, but the reference pass's R/B# %s",
                         k,
                         "rise did not fall in die 1's data input (no comparison)"
                         ));
      end else begin
        n_cmp++;
        if (stat[1] - cf1[1] > worst) worst = stat[1] - cf1[1];
        if (stat[1] - cf1[1] > stat[0] - cf1[0]) begin
          n_worse++;
          idn_env_log::err("test", $sformatf(
                           "round %0d: die 0 polled %0d cycles after die 1's 10h with %s %0d",
                           k,
                           stat[1] - cf1[1],
                           "suspend, without",
                           stat[0] - cf1[0]
                           ));
        end
      end
    end
  endtask

  task body();
    idn_cmd w;
    int unsigned nround = 10;
    int unsigned off0 = 0, off_step = 10;
    if (!$value$plusargs("mode=%s", mode)) mode = "prog";
    void'($value$plusargs("nround=%d", nround));
    void'($value$plusargs("off0=%d", off0));
    elag = ELAG;
    void'($value$plusargs("elag=%d", elag));
    d0_erase = $test$plusargs("d0_erase");
    void'($value$plusargs("off_step=%d", off_step));
    foreach (env.phy[c]) begin
      env.phy[c].rb_fall_dly = T_WB;
      env.phy[c].chk_susp = 1;
      env.phy[c].susp_rise_win = WIN + 1;
    end
    env.phy[0].sect_bytes = idn_area_bytes(CFG, TT);
    fast_nand(100, 400, 400);
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_SUSPEND), {23'd0, 1'b1, OP_SUSP_R});
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RESUME), {23'd0, 1'b1, OP_RES_R});
    set_susp_en(1);
    env.regs.write(idn_reg_model::SUSP_CTRL, {4'd0, 4'd4, 24'(MIN_RUN_R)});
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_WB), T_WB);
    env.sync_ctl();
    w = mk(IDN_OPC_PROGRAM, 1, 2'b11, BLK_1, 0, '0, TT);
    do_cmd(w, 0);
    w = mk(IDN_OPC_PROGRAM, 0, 2'b01, BLK_0, 0, '0, TT);
    do_cmd(w, 0);
    fork
      rb_mon();
    join_none
    for (int k = 0; k < nround; k++) begin
      if (mode == "din") round_din(k, off0 + k * off_step);
      else round_rd(k);
    end
    if (mode == "din")
      $display(
          "IDN-MEASURE susp_poll din: %0d rounds, %0d reached the case, %0d %s %0d, %0d %s",
          n_round,
          n_hit,
          n_cmp,
          "rounds compared, worst 10h to status with suspend",
          worst,
          n_worse,
          "later than without"
      );
    else
      $display(
          "IDN-MEASURE susp_poll %s: %0d rounds, %0d reached the case, %0d polls, %s %0d, %s",
          mode,
          n_round,
          n_hit,
          n_poll,
          "worst R/B# to poll",
          worst,
          $sformatf(
              "%0d not below the bound", n_over
          )
      );
    $display("IDN-MEASURE susp_poll %s: %0d suspend commands, %0d with R/B# high beyond %0d", mode,
             n_susp, n_viol, WIN);
    if (n_hit == 0) idn_env_log::err("test", "no round reached the case (check not run)");
  endtask
endclass

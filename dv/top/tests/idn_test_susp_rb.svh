// idn_test_susp_rb: no program or erase suspend to a die whose R/B# has risen (sequencer
// chapter, Events: the suspend is taken only once T_WB + 4 cycles have passed since the job
// that began the busy phase, and only while the die's synchronized R/B# is low; a die whose
// R/B# is high has finished and the suspend is dropped; left open by design only R/B#
// rising within the synchronizer latency before the suspend is taken). CTRL.SUSP_EN with
// SUSPEND 61h and RESUME D1h enabled, SUSP_CTRL minimum run 100, T_WB 40; channel 0, die tR
// 100, tPROG 400, tBERS 400, POLL_FIRST_R 300; every die pulls R/B# low exactly T_WB after a
// busy command (PHY model rb_fall_dly). Per round, die 1 gets a two-plane full-page read
// and, PRE cycles later, die 0 a one-sector program (+mode=prog) or an erase (+mode=erase);
// a one-plane full-page read of die 0 is posted DLY cycles after die 0's 80h (60h) appears
// on its bus, so it wants a suspend while die 0 is busy and die 1's data output, a bus job
// that no suspend is inserted into, holds the bus; PRE and DLY step per round. Window: the
// 61h may find the die's R/B# pin high only if it rose at most WIN = 5 cycles before: the
// T_WB row's 4 cycles (PHY input flop, two-flop synchronizer, one cycle; sequencer chapter,
// CE# and timing rules) and the PHY adapter's output register (PHY adapter chapter, Pins).
// The PHY model checks every suspend command (chk_susp, its window susp_rise_win = WIN + 1:
// a rise fewer than that many cycles before; also T_WB plus its synchronizer latency after
// the busy command) and the test reports each 61h
// against the R/B# edges the model recorded. At least one round must reach the case: die 0's
// R/B# rising during die 1's page data output (PHY model poll latency records) after its
// read was accepted; else the check did not run and the test fails. Every command must
// complete OK with its data (scoreboard, reference model; the programs are checked on the
// die).
class idn_test_susp_rb extends idn_test_base;
  localparam logic [7:0] OP_SUSP_R = 8'h61;
  localparam logic [7:0] OP_RES_R = 8'hD1;
  localparam int unsigned MIN_RUN_R = 100;
  localparam int unsigned T_WB = 40;
  localparam int unsigned WIN = 5;
  localparam int unsigned TT = 5;
  localparam int unsigned BLK_1 = 50;  // die 1's two-plane page
  localparam int unsigned BLK_0 = 51;  // die 0's page read
  localparam int unsigned BLK_W = 60;  // die 0's programs and erases, one block per round
  string mode;
  longint rise_q[$], fall_q[$];
  int unsigned n_viol, n_hit, n_susp;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(1_500_000);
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

  // Scheduler acceptance of the tag (probe what 2), -1 when not seen.
  function longint accept_cyc(int unsigned tag, longint from);
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.what == 2 && e.tag0 == tag && e.cyc >= from) return e.cyc;
    end
    return -1;
  endfunction

  task round(int unsigned k, int unsigned pre, int unsigned dly);
    idn_nand_pkg::idn_nand_die d0 = env.phy[0].die[0];
    idn_cmd r1, w0, r0;
    longint t0, t_op, t_acc, c, lr, lf;
    bit erase = (mode == "erase");
    logic [7:0] op_start = erase ? 8'h60 : 8'h80;
    int unsigned np0 = env.phy[0].plat.size();
    bit hit = 0;
    longint t30, t_out, h_rise = -1, h_next = -1;
    string what;
    t0 = env.evif.ccyc;
    r1 = mk(IDN_OPC_READ, 1, 2'b11, BLK_1, 0, '0, TT);
    env.fw.submit(r1, 1);
    if (pre != 0) env.wait_core(pre);
    if (erase) w0 = mk(IDN_OPC_ERASE, 0, 2'b01, BLK_W + k, 0, '0, TT);
    else w0 = mk(IDN_OPC_PROGRAM, 0, 2'b01, BLK_W + k, 0, 32'h0000_0001, TT);
    env.fw.submit(w0, 2);
    idn_nand_ops::wait_op(env, d0, op_start, t0, 100000, t_op);
    if (t_op < 0) begin
      idn_env_log::err("test", $sformatf("round %0d: no %02Xh on die 0", k, op_start));
      return;
    end
    if (dly != 0) env.wait_core(dly);
    r0 = mk(IDN_OPC_READ, 0, 2'b01, BLK_0, 0, '0, TT);
    env.fw.submit(r0, 3);
    wait_done(r1);
    wait_done(w0);
    wait_done(r0);
    env.wait_core(200);
    t_acc = accept_cyc(r0.tag, t0);
    // The case: die 0's busy phase ends during die 1's page data output, after its read was
    // accepted and with no suspend of die 0 between (so the suspend the read wants waits
    // while die 1 holds the bus).
    for (int i = np0; i < env.phy[0].plat.size(); i++) begin
      longint rise = env.phy[0].plat[i].rise;
      if (env.phy[0].plat[i].die == 0 && env.phy[0].plat[i].xdie == 1 &&
          env.phy[0].plat[i].during && rise > t_op && t_acc >= 0 && t_acc < rise &&
          idn_nand_ops::n_op(
              d0, OP_SUSP_R, t_acc, rise
          ) == 0) begin
        hit = 1;
        h_rise = rise;
        h_next = env.phy[0].plat[i].poll;
      end
    end
    if (hit) n_hit++;
    foreach (d0.cmd_log[j]) begin
      if (d0.cmd_log[j].cyc <= t0 || d0.cmd_log[j].op != OP_SUSP_R) continue;
      c  = d0.cmd_log[j].cyc;
      lr = idn_nand_ops::last_le(rise_q, c);
      lf = idn_nand_ops::last_le(fall_q, c);
      n_susp++;
      if (lr > lf && c - lr > WIN) begin
        n_viol++;
        idn_env_log::err("test", $sformatf(
                         "round %0d: %02Xh to die 0 at cycle %0d, %0d cycles after %s",
                         k,
                         OP_SUSP_R,
                         c,
                         c - lr,
                         $sformatf(
                             "its R/B# rose at %0d (allowed: %0d)", lr, WIN
                         )
                         ));
      end else begin
        idn_env_log::info("test", $sformatf(
                          "round %0d: %02Xh to die 0 at cycle %0d, R/B# %s",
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
    // Die 1's read confirm and the first column change of its output (06h, two planes).
    t30   = idn_nand_ops::first_op(env.phy[0].die[1], 8'h30, t0);
    t_out = idn_nand_ops::first_op(env.phy[0].die[1], 8'h06, t0);
    if (hit)
      what = $sformatf(
          "its R/B# rose at %0d during die 1's data output, next bus event %0d", h_rise, h_next
      );
    else what = "case not reached";
    idn_env_log::info("test", $sformatf(
                      "round %0d (%s, pre %0d, dly %0d): die 1 30h at %0d, output at %0d; %s",
                      k,
                      mode,
                      pre,
                      dly,
                      t30,
                      t_out,
                      $sformatf(
                          "die 0 %02Xh at %0d, read accepted %0d, %s", op_start, t_op, t_acc, what
                      )
                      ));
  endtask

  // Offsets (core cycles; T_CA 4 at reset). Order: die 1's read must reach the bus before die 0's
  // command. The read is issued only once the buffer has reserved its 2 * SPP slots (one per cycle
  // from the grant, the head slot count + 1 cycles after it, buffer chapter: R = 2 * SPP + 1,
  // datacenter 33, boot 9); an erase reserves nothing and needs no data, so posted in the same
  // cycle it overtakes the read by about R (measured: at PRE 0 its 60h came before die 1's read
  // start in all 10 rounds of the datacenter form and in 1 of 10 of the boot form; datacenter at
  // PRE 33 in 4 of 10, at PRE 60 in none). So +mode=erase defaults PRE0 to 2 * R (R to cancel the
  // reservation, R of margin: datacenter 66, boot 18); a program waits for its sector's host data
  // and its encoding, and the program forms keep PRE0 0. Window: with the read first, die 0's start
  // waits behind die 1's read start (00h .. 32h, R/B#, 00h .. 30h) and comes about 15 cycles after
  // its 30h (CE# switch); from die 0's 60h at t: die 1's output starts at its 30h + POLL_FIRST_R
  // (300) + the CE# switch, O = t + 301, and die 0's R/B# rises at its D0h + tBERS, E = t + 4 *
  // T_CA + 400 = t + 416 (the PHY model records the pin at t + 417); die 1's output, 2 * SPP
  // sectors of ceil(A(t) / PHY_BEATS) cycles (t = 5: datacenter 32 of 261, with the column changes
  // about 8,650 cycles; boot 8 of 133, about 1,100), outlasts E - O in both configurations. The
  // case needs die 0's read accepted after O - s (s: from the acceptance to the 61h on a free bus,
  // 30 to 40 measured on the datacenter bench; earlier, the 61h goes before die 1's output with
  // R/B# low) and by E; the acceptance comes L after the posting (30 to 37 datacenter, about 50
  // boot): DLY from about 301 - 40 - 30 = 231 to 416 - 37 = 379 (datacenter). None of the window's
  // figures depends on the page size, so both forms sweep DLY 180 + 15 k (k < 10): the rounds below
  // the window check 61h with R/B# low, the others reach the case (measured at the default PRE:
  // datacenter DLY 240 to 315, boot 225 to 315). Each round reports die 1's 30h and output start,
  // and for the case die 0's R/B# rise and its next bus event.
  task body();
    idn_cmd w;
    int unsigned nround = 10;
    int unsigned pre0 = 0, pre_step = 0, dly0 = 0, dly_step = 30;
    if (!$value$plusargs("mode=%s", mode)) mode = "prog";
    // The erase's order offset (header: twice die 1's slot reservation time).
    if (mode == "erase") pre0 = 2 * (2 * SPP + 1);
    void'($value$plusargs("nround=%d", nround));
    void'($value$plusargs("pre0=%d", pre0));
    void'($value$plusargs("pre_step=%d", pre_step));
    void'($value$plusargs("dly0=%d", dly0));
    void'($value$plusargs("dly_step=%d", dly_step));
    foreach (env.phy[c]) begin
      env.phy[c].rb_fall_dly = T_WB;
      env.phy[c].chk_susp = 1;
      env.phy[c].susp_rise_win = WIN + 1;
    end
    fast_nand(100, 400, 400);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_R), 300);
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_SUSPEND), {23'd0, 1'b1, OP_SUSP_R});
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RESUME), {23'd0, 1'b1, OP_RES_R});
    env.regs.write(idn_reg_model::CTRL, env.regs.get(idn_reg_model::CTRL
                   ) | 32'(1 << idn_reg_model::CTRL_SUSP_EN));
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
    for (int k = 0; k < nround; k++) round(k, pre0 + k * pre_step, dly0 + k * dly_step);
    idn_env_log::info("test", $sformatf(
                      "%0d rounds, %0d reached the case, %0d suspend commands, %0d %s",
                      nround,
                      n_hit,
                      n_susp,
                      n_viol,
                      "with R/B# high beyond the window"
                      ));
    if (n_hit == 0)
      idn_env_log::err("test", "no round reached the case (die 0 ready during die 1's output)");
  endtask
endclass

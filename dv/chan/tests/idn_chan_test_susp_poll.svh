// chan_susp_poll: R/B#-to-poll time of a die whose suspend start waits for the bus. The
// sequencer chapter (Events) withdraws such a start when its die shows ready, and the die asks
// for its poll at once; R/B#-to-poll time bounds that poll by T_s + POLL_INT + 4 cycles from
// R/B# (T_s: measured output time of the sector in progress at R/B# + 4, or the next one).
// Set-up of chan_susp_drop (CTRL.SUSP_EN, 61h and D1h entries, T_WB 40, tR 100, tPROG and
// tBERS 400, POLL_FIRST_R 300); the test plays the die scheduler. Die 0's suspend is taken
// while a long job of die 1 holds the bus, and die 0's R/B# rises during that job:
// 1. die 0's one-sector program, then die 1's two-plane full-page data output; the suspend
//    posted 100 cycles after die 0's 80h;
// 2. die 0's one-sector program, then die 1's two-plane full-page program data input (with
//    three dies or more, a program of die 2 posted during it); run with CTRL.SUSP_EN clear
//    and no suspend (reference), then with the suspend as in 1;
// 3. die 0's erase inserted into die 1's two-plane full-page data output, and its suspend.
// Checks: in 1 and 3, die 0's first 70h/78h after its R/B# pin rose comes within T_s +
// POLL_INT + 4 cycles (T_s from the PHY model's sector log); in 2, die 1's last confirm to
// die 0's first status command with the suspend is at most the same without. Each phase must
// reach its case (suspend posted by T_WB + 4 after die 0's confirm, die 1's job on the bus by
// then, the rise after the take and during die 1's job, no 61h to die 0), else the test fails.
// As in chan_susp_drop: no 61h over 4 cycles after R/B# rose, no SUSPENDED, die 0's operation
// completes once with its status. The bench's +cycles watchdog and a limit on every wait.
class idn_chan_test_susp_poll extends idn_chan_test;
  // R/B# synchronizer latency of the sequencer chapter: the die context sees R/B# high four
  // cycles after the pin.
  localparam int unsigned RB_SYNC = 4;
  // Cycles allowed from die 0's confirm beat to the end of its start job: the suspend is taken
  // T_WB + 4 cycles after that end, and must be taken before the die context sees R/B# high.
  localparam int unsigned JOB_END_SLACK = 32;
  localparam int unsigned SUSP_DLY = 100;  // suspend posted this long after die 0's 80h
  localparam longint PHASE_LIM = 100000;  // cycle limit of each wait
  typedef struct {
    longint post;  // PHY cycle the suspend was accepted (-1: none posted)
    longint conf;  // die 0's confirm (10h or D0h)
    longint x_first;  // die 1's job: first beat
    longint x_last;  // die 1's job: last data-out beat, or its last confirm (10h)
    longint rise;  // die 0's R/B# pin rise after its confirm
    longint poll;  // die 0's first status command at or after the rise
    longint t_s;  // output time of die 1's sector in progress at rise + 4 (data output)
  } fig_t;
  longint rises[$];  // PHY cycles of die 0's R/B# pin rises
  longint rb_rise = -1;  // the last one
  bit rb_high = 1'b1;
  int unsigned n61;  // 61h commands to die 0 seen
  longint cyc_off;  // PHY cycle minus environment cycle
  int unsigned sec_bytes;  // sector area of die 1's reads

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // Die 0's R/B# pin, and every 61h in its command log against it.
  task automatic watch();
    int unsigned seen = 0;
    logic [7:0] c61 = ctl.opt[IDN_OPT_SUSPEND].code;
    forever begin
      @(posedge env.vif.clk);
      if (env.phy.vif.rb_n[0] !== rb_high) begin
        rb_high = env.phy.vif.rb_n[0];
        if (rb_high) begin
          rb_rise = env.phy.cyc;
          rises.push_back(rb_rise);
        end
      end
      if (env.phy.die[0].cmd_log.size() < seen) seen = 0;
      while (seen < env.phy.die[0].cmd_log.size()) begin
        longint t = env.phy.die[0].cmd_log[seen].cyc;
        if (env.phy.die[0].cmd_log[seen].op == c61) begin
          n61++;
          if (rb_high && rb_rise >= 0 && t - rb_rise > RB_SYNC)
            env.err($sformatf(
                    "61h to die 0 at cycle %0d, %0d cycles after its R/B# rose (%0d allowed)",
                    t,
                    t - rb_rise,
                    RB_SYNC
                    ));
        end
        seen++;
      end
    end
  endtask

  // Waits for die d's first command c from the call on; returns its cycle, or -1.
  task automatic wait_cmd(int unsigned d, logic [7:0] c, output longint t);
    longint t0 = env.phy.cyc;
    t = -1;
    while (t < 0 && env.phy.cyc - t0 < PHASE_LIM) begin
      @(negedge env.vif.clk);
      t = first_cmd(d, c, t0);
    end
  endtask

  // Cycle of die d's first command c (any command when any is set, a status command when
  // stat is set) at or after cycle from; -1 if none.
  function longint first_cmd(int unsigned d, logic [7:0] c, longint from, bit any = 0,
                             bit stat = 0);
    foreach (env.phy.die[d].cmd_log[i]) begin
      idn_nand_die::cmd_log_t e = env.phy.die[d].cmd_log[i];
      if (e.cyc < from) continue;
      if (any || (stat && env.phy.is_status(e.op)) || (!stat && e.op == c)) return e.cyc;
    end
    return -1;
  endfunction

  // Commands c to die d from cycle from on.
  function int unsigned count_cmd(int unsigned d, logic [7:0] c, longint from);
    int unsigned n = 0;
    foreach (env.phy.die[d].cmd_log[i])
    if (env.phy.die[d].cmd_log[i].cyc >= from && env.phy.die[d].cmd_log[i].op == c) n++;
    return n;
  endfunction

  // First R/B# rise of die 0 after cycle t; -1 if none.
  function longint rise_after(longint t);
    foreach (rises[i]) if (rises[i] > t) return rises[i];
    return -1;
  endfunction

  function idn_chan_op_rec mk_susp(idn_chan_op_rec p);
    idn_chan_op_rec s = mk(IDN_NOP_SUSPEND, 0, p.op.plane_mask, p.op.block, p.op.page);
    s.op.tag = p.op.tag;
    return s;
  endfunction

  // The end of a phase: die 0's operation p completes once without a SUSPENDED for its
  // suspend s (null: none posted); die 1's operation x completes.
  task automatic finish_phase(string what, idn_chan_op_rec p, idn_chan_op_rec s, idn_chan_op_rec x,
                              int unsigned n_susp0);
    longint t0 = env.cyc;
    while (!p.done && !(s != null && s.done) && env.cyc - t0 < PHASE_LIM) @(negedge env.vif.clk);
    if (!p.done && !(s != null && s.done)) begin
      env.err($sformatf("%s: neither OP_DONE nor SUSPENDED", what));
      return;
    end
    if (s != null && s.done) begin
      idn_chan_op_rec m = mk(IDN_NOP_RESUME, 0, p.op.plane_mask, p.op.block, p.op.page);
      env.err($sformatf("%s: SUSPENDED reported for an operation that had finished", what));
      m.op.tag = p.op.tag;
      env.issue(m);
    end else if (s != null) begin
      // The suspend is dropped without an event: the test retires it.
      env.give_up(s);
    end
    env.wait_idle();
    if (p.n_od != 1)
      env.err($sformatf("%s: %0d OP_DONE events of die 0's operation", what, p.n_od));
    if (env.phy.die[0].n_susp != n_susp0) env.err($sformatf("%s: die 0 was suspended", what));
    if (!x.done) env.err($sformatf("%s: die 1's operation did not complete", what));
  endtask

  // Die 0's confirm c, its R/B# rise and first status command after it, and the suspend's
  // posting, from cycle t_ph on; x_first and x_last are set by the caller.
  function void fig_die0(logic [7:0] c, longint t_ph, idn_chan_op_rec s, ref fig_t f);
    f.post = (s != null && s.accepted) ? s.t_acc + cyc_off : -1;
    f.conf = first_cmd(0, c, t_ph);
    f.rise = f.conf < 0 ? -1 : rise_after(f.conf);
    f.poll = f.rise < 0 ? -1 : first_cmd(0, 8'h00, f.rise, 0, 1);
  endfunction

  // Whether phase what reached its case: the suspend (if posted) accepted in time to be taken
  // T_WB + 4 after die 0's confirm, die 1's job on the bus by then, the take before the die
  // context sees R/B# high, die 0's R/B# rise during die 1's job, no 61h to die 0.
  function bit reached(string what, fig_t f, bit susp, longint t_ph);
    longint take = f.conf + longint'(ctl.tim[IDN_TIM_WB]) + RB_SYNC;
    string  why = "";
    if (f.conf < 0 || f.rise < 0 || f.poll < 0 || f.x_first < 0 || f.x_last < 0)
      why = "die 0's confirm, rise or status command, or die 1's job, not found";
    else if (susp && f.post < 0) why = "the suspend was not accepted";
    else if (susp && f.post > take)
      why = "the suspend was accepted after T_WB + 4 from the confirm";
    else if (susp && f.x_first >= take)
      why = "die 1's job had not begun when the suspend was taken";
    else if (susp && take + JOB_END_SLACK >= f.rise + RB_SYNC)
      why = "the suspend could not be taken before R/B# rose";
    else if (!(f.rise > f.x_first && f.rise + RB_SYNC < f.x_last))
      why = "die 0's R/B# did not rise during die 1's job";
    else if (count_cmd(0, ctl.opt[IDN_OPT_SUSPEND].code, t_ph) != 0) why = "a 61h reached die 0";
    $display(
        "IDN-INFO chan_susp_poll %s: suspend %0d, confirm %0d, die 1 %0d..%0d, R/B# %0d, poll %0d",
        what, f.post, f.conf, f.x_first, f.x_last, f.rise, f.poll);
    if (why != "") env.err($sformatf("%s: case not reached (check not run): %s", what, why));
    return why == "";
  endfunction

  // Data-output phase: die 1's job from its first command after its 30h to its last data-out
  // beat; the R/B#-to-poll bound. Returns the time, -1 when the case was not reached.
  function longint check_dout(string what, logic [7:0] c, longint t_ph, idn_chan_op_rec s,
                              output longint bound);
    fig_t   f;
    longint t30 = first_cmd(1, ctl.opt[IDN_OPT_READ_2].code, t_ph);
    longint sf, sl;
    bound = -1;
    fig_die0(c, t_ph, s, f);
    f.x_first = t30 < 0 ? -1 : first_cmd(1, 8'h00, t30 + 1, 1);
    f.x_last  = -1;
    foreach (env.phy.slog[i])
    if (env.phy.slog[i].die == 1 && env.phy.slog[i].first >= t_ph) f.x_last = env.phy.slog[i].last;
    if (!reached(what, f, 1, t_ph)) return -1;
    if (!env.phy.sect_at(1, f.rise + RB_SYNC, sf, sl)) begin
      env.err($sformatf("%s: no sector of die 1 at R/B# + %0d (check not run)", what, RB_SYNC));
      return -1;
    end
    f.t_s = sl - sf + 1;
    bound = f.t_s + longint'(ctl.tim[IDN_TIM_POLL_I]) + RB_SYNC;
    $display("IDN-INFO chan_susp_poll %s: R/B# to poll %0d cycles, T_s %0d, bound %0d", what,
             f.poll - f.rise, f.t_s, bound);
    if (f.poll - f.rise > bound)
      env.err($sformatf(
              "%s: die 0 polled %0d cycles after R/B# rose, %0d allowed (T_s %0d + POLL_INT + %0d)",
              what,
              f.poll - f.rise,
              bound,
              f.t_s,
              RB_SYNC
              ));
    return f.poll - f.rise;
  endfunction

  // Data-input phase: die 0's one-sector program of block b0, then die 1's two-plane
  // full-page program of block b1, with die 0's suspend when susp is set; with three dies or
  // more, die 2's one-sector program of block b0 is posted once die 1's data input has begun,
  // so its start waits for the bus beside die 0's poll (polls go first) or suspend start.
  // Returns the cycles from die 1's last confirm to die 0's first status command, -1 when the
  // case was not reached.
  task automatic run_din(string what, bit susp, int unsigned b0, int unsigned b1, output longint d);
    idn_chan_op_rec p, s, x, y;
    idn_pkg::idn_smask_t sm = '0;
    longint t_ph = env.phy.cyc;
    longint t, t2;
    int unsigned ns0 = env.phy.die[0].n_susp;
    fig_t f;
    d = -1;
    sm[0] = 1'b1;
    p = mk_prog(0, 2'b01, b0, 0, sm);
    env.issue(p);
    wait_cmd(0, ctl.opt[IDN_OPT_PROG_1].code, t);
    if (t < 0) begin
      env.err($sformatf("%s: no 80h of die 0", what));
      return;
    end
    x = mk_prog(1, 2'b11, b1, 0, smask_of(2'b11, 1'b0));
    env.issue(x);
    s = null;
    repeat (SUSP_DLY) @(negedge env.vif.clk);
    if (susp) begin
      s = mk_susp(p);
      env.issue(s);
    end
    y = null;
    if (ND >= 3) begin
      wait_cmd(1, ctl.opt[IDN_OPT_PROG_1].code, t);
      if (t < 0) begin
        env.err($sformatf("%s: no 80h of die 1", what));
        return;
      end
      y = mk_prog(2, 2'b01, b0, 0, sm);
      env.issue(y);
    end
    finish_phase(what, p, s, x, ns0);
    if (y != null && !y.done) env.err($sformatf("%s: die 2's program did not complete", what));
    fig_die0(ctl.opt[IDN_OPT_PROG_2].code, t_ph, s, f);
    f.x_first = first_cmd(1, ctl.opt[IDN_OPT_PROG_1].code, t_ph);
    f.x_last  = f.x_first < 0 ? -1 : first_cmd(1, ctl.opt[IDN_OPT_PROG_2].code, f.x_first);
    if (!reached(what, f, susp, t_ph)) return;
    if (y != null) begin
      // Die 2's start waited for the end of die 1's data input.
      t2 = first_cmd(2, ctl.opt[IDN_OPT_PROG_1].code, t_ph);
      $display("IDN-INFO chan_susp_poll %s: die 2's 80h %0d", what, t2);
      if (t2 < f.x_last) begin
        env.err($sformatf(
                "%s: case not reached (check not run): %s",
                what,
                "die 2's start did not wait for die 1's data input"
                ));
        return;
      end
    end
    d = f.poll - f.x_last;
    $display("IDN-INFO chan_susp_poll %s: die 1's last confirm to die 0's poll %0d cycles", what,
             d);
  endtask

  virtual task body();
    idn_chan_op_rec p, s, x;
    idn_pkg::idn_smask_t sm;
    longint t, t0, t_ph, b1, b3, d_ref, d_sus;
    longint lat1, lat3;
    int unsigned ns0;
    int unsigned cnt0;
    ctl.opt[IDN_OPT_SUSPEND] = '{en: 1'b1, code: 8'h61};
    ctl.opt[IDN_OPT_RESUME] = '{en: 1'b1, code: 8'hD1};
    ctl.susp_en = 1'b1;
    ctl.susp_min_run = 100;
    ctl.tim[IDN_TIM_WB] = 40;
    fast_dies(100, 400, 400);
    ctl.tim[IDN_TIM_POLL_R] = 300;
    apply();
    env.phy.chk_susp = 1'b1;
    sec_bytes = idn_area_bytes(CFG, CFG.T_MAX);
    env.phy.sect_bytes = sec_bytes;
    env.max_out = 3;
    @(posedge env.vif.clk);
    cyc_off = env.phy.cyc - env.cyc;
    fork
      watch();
    join_none
    sm = '0;
    sm[0] = 1'b1;

    // 1. Die 1's data output holds the bus after die 0's program data input.
    t_ph = env.phy.cyc;
    fill_page(1, 40, 0, 1);
    fill_page(1, 40, 1, 1);
    x = mk_read(1, 2'b11, 40, 1, smask_of(2'b11, 1'b0));
    env.issue(x);
    wait_cmd(1, ctl.opt[IDN_OPT_READ_2].code, t);
    if (t < 0) begin
      env.err("phase 1: no 30h of die 1");
      return;
    end
    // Die 0's program starts while die 1 waits for its first check (POLL_FIRST_R), so die
    // 1's data output is granted at the end of die 0's data input, before die 0's suspend
    // can be taken (T_WB + 4 after the confirm); the suspend's start then waits for it.
    repeat (150) @(negedge env.vif.clk);
    p = mk_prog(0, 2'b01, 41, 0, sm);
    env.issue(p);
    wait_cmd(0, ctl.opt[IDN_OPT_PROG_1].code, t);
    if (t < 0) begin
      env.err("phase 1: no 80h of die 0");
      return;
    end
    repeat (SUSP_DLY) @(negedge env.vif.clk);
    s   = mk_susp(p);
    ns0 = env.phy.die[0].n_susp;
    env.issue(s);
    finish_phase("phase 1", p, s, x, ns0);
    lat1 = check_dout("phase 1", ctl.opt[IDN_OPT_PROG_2].code, t_ph, s, b1);

    // 2. Die 1's program data input holds the bus after die 0's: reference without suspend
    // (CTRL.SUSP_EN clear), then the same input with it.
    ctl.susp_en = 1'b0;
    apply();
    run_din("phase 2 reference", 1'b0, 42, 43, d_ref);
    ctl.susp_en = 1'b1;
    apply();
    run_din("phase 2 suspend", 1'b1, 44, 45, d_sus);
    if (d_ref >= 0 && d_sus >= 0 && d_sus > d_ref)
      env.err($sformatf(
              "phase 2: die 0 polled %0d cycles after die 1's confirm with suspend, %0d without",
              d_sus,
              d_ref
              ));

    // 3. Erase of die 0 started between two sectors of die 1's data output, and its suspend.
    t_ph = env.phy.cyc;
    fill_page(1, 46, 0, 1);
    fill_page(1, 46, 1, 1);
    fill_page(0, 47, 0, 0);
    x = mk_read(1, 2'b11, 46, 1, smask_of(2'b11, 1'b0));
    env.issue(x);
    cnt0 = env.phy.die[1].n_dout_data;
    t0   = env.cyc;
    while (env.phy.die[1].n_dout_data == cnt0 && env.cyc - t0 < PHASE_LIM) @(negedge env.vif.clk);
    if (env.phy.die[1].n_dout_data == cnt0) begin
      env.err("phase 3: no data output of die 1");
      return;
    end
    p = mk(IDN_NOP_ERASE, 0, 2'b01, 47);
    env.issue(p);
    s   = mk_susp(p);
    ns0 = env.phy.die[0].n_susp;
    env.issue(s);
    finish_phase("phase 3", p, s, x, ns0);
    lat3 = check_dout("phase 3", ctl.opt[IDN_OPT_ERASE_2].code, t_ph, s, b3);
    $display(
        "IDN-MEASURE chan_susp_poll: R/B# to poll %0d (bound %0d) after a program, %0d %s", lat1,
        b1, lat3,
        $sformatf(
            "(bound %0d) after an erase; die 1's confirm to poll %0d with suspend, %0d without",
            b3, d_sus, d_ref));
    idn_nand_log::info("chan", $sformatf(
                       "susp_poll: %0d 61h commands to die 0, %0d suspend commands checked",
                       n61,
                       env.phy.n_susp_chk
                       ));
  endtask
endclass

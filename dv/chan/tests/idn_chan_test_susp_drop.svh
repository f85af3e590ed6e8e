// chan_susp_drop: a suspend that waits for the bus while its die finishes. The sequencer
// chapter (Events) takes a suspend only while the die's synchronized R/B# is low; a die whose
// synchronized R/B# is high has finished, and the suspend is then dropped without an event,
// so the operation ends with its own OP_DONE. Left open: R/B# rising within the synchronizer
// latency (4 cycles, the T_WB row of the sequencer chapter) before the suspend is sent.
// CTRL.SUSP_EN with the SUSPEND (61h) and RESUME (D1h) entries enabled, SUSP_CTRL minimum run
// 100, T_WB 40, tR 100, tPROG and tBERS 400, POLL_FIRST_R 300; the test plays the die
// scheduler. In each phase die 0's suspend is posted while its operation runs, and a long
// bus job of die 1 holds the bus while die 0's R/B# rises:
// 1. die 1's two-plane full-page read and die 0's one-sector program; die 1's data output
//    follows die 0's data input; the suspend is posted 100 cycles after die 0's 80h;
// 2. die 0's one-sector program, then die 1's two-plane full-page program, whose data input
//    follows die 0's; the suspend as in 1;
// 3. die 0's erase posted during die 1's two-plane full-page data output (the erase start
//    runs between two of its sectors), with its suspend.
// Checks, from the die model's command log and the R/B# pin of the PHY interface: no 61h
// reaches die 0 after its R/B# has been high for more than 4 cycles (also the PHY model's
// suspend check); no SUSPENDED comes; die 0's operation completes once with its status, data
// or erased block; in phases 1 and 2 a read of die 0 runs after it. Each phase also checks
// its own stimulus: die 0's R/B# rose after the suspend was accepted, during die 1's transfer.
class idn_chan_test_susp_drop extends idn_chan_test;
  localparam int unsigned RB_LAT = 4;
  bit rb_high = 1'b1;  // die 0's R/B# pin
  longint rb_rise = -1;  // PHY cycle of die 0's last R/B# rise
  int unsigned n61;  // 61h commands to die 0 seen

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
        if (rb_high) rb_rise = env.phy.cyc;
      end
      if (env.phy.die[0].cmd_log.size() < seen) seen = 0;
      while (seen < env.phy.die[0].cmd_log.size()) begin
        longint t = env.phy.die[0].cmd_log[seen].cyc;
        if (env.phy.die[0].cmd_log[seen].op == c61) begin
          n61++;
          if (rb_high && rb_rise >= 0 && t - rb_rise > RB_LAT)
            env.err($sformatf(
                    "61h to die 0 at cycle %0d, %0d cycles after its R/B# rose (%0d allowed)",
                    t,
                    t - rb_rise,
                    RB_LAT
                    ));
        end
        seen++;
      end
    end
  endtask

  // Cycle of die d's first command c at or after the call, or -1 after lim cycles.
  task automatic wait_cmd(int unsigned d, logic [7:0] c, longint lim, output longint t);
    int unsigned n = env.phy.die[d].cmd_log.size();
    longint t0 = env.cyc;
    t = -1;
    while (t < 0 && env.cyc - t0 < lim) begin
      @(negedge env.vif.clk);
      if (env.phy.die[d].cmd_log.size() < n) n = 0;
      while (t < 0 && n < env.phy.die[d].cmd_log.size()) begin
        if (env.phy.die[d].cmd_log[n].op == c) t = env.phy.die[d].cmd_log[n].cyc;
        n++;
      end
    end
  endtask

  function idn_chan_op_rec mk_susp(idn_chan_op_rec p);
    idn_chan_op_rec s = mk(IDN_NOP_SUSPEND, 0, p.op.plane_mask, p.op.block, p.op.page);
    s.op.tag = p.op.tag;
    return s;
  endfunction

  // Die 1's transfer counter: data-in bytes of programs (din) or data-out bytes.
  function int unsigned xfer_cnt(bit din);
    return din ? env.phy.die[1].n_din_prog : env.phy.die[1].n_dout_data;
  endfunction

  // The end of a phase: die 0's operation p completes once without a SUSPENDED for its
  // suspend s; the stimulus had die 0's R/B# rise after s was accepted while die 1's
  // transfer (xfer_cnt(din) from cnt0 on) was under way.
  task automatic finish_phase(string what, idn_chan_op_rec p, idn_chan_op_rec s, bit din,
                              int unsigned cnt0, int unsigned n_susp0);
    longint t0 = env.cyc;
    longint rise0 = rb_rise;
    int unsigned at_rise = 0;
    bit rose = 0;
    bit acc = 0;
    idn_chan_op_rec m;
    while (!p.done && !s.done && env.cyc - t0 < 100000) begin
      @(negedge env.vif.clk);
      if (!rose && rb_rise != rise0) begin
        rose = 1;
        at_rise = xfer_cnt(din);
        acc = s.accepted;
      end
    end
    if (!p.done && !s.done) begin
      env.err($sformatf("%s: neither OP_DONE nor SUSPENDED", what));
      return;
    end
    if (s.done) begin
      env.err($sformatf("%s: SUSPENDED reported for an operation that had finished", what));
      m = mk(IDN_NOP_RESUME, 0, p.op.plane_mask, p.op.block, p.op.page);
      m.op.tag = p.op.tag;
      env.issue(m);
    end else begin
      // The suspend is dropped without an event: the test retires it.
      env.give_up(s);
    end
    env.wait_idle();
    if (!rose)
      env.err($sformatf("%s: stimulus: die 0's R/B# did not rise after the suspend", what));
    else if (!acc)
      env.err($sformatf("%s: stimulus: R/B# rose before the suspend was accepted", what));
    else if (!(at_rise > cnt0 && at_rise < xfer_cnt(din)))
      env.err($sformatf(
              "%s: stimulus: die 0's R/B# rose outside die 1's transfer (%0d of %0d..%0d)",
              what,
              at_rise,
              cnt0,
              xfer_cnt(
                  din
              )
              ));
    if (p.n_od != 1)
      env.err($sformatf("%s: %0d OP_DONE events of die 0's operation", what, p.n_od));
    if (env.phy.die[0].n_susp != n_susp0) env.err($sformatf("%s: die 0 was suspended", what));
  endtask

  // A read of die 0 after its operation: the die is free again.
  task automatic read_after(string what, int unsigned blk);
    idn_chan_op_rec r;
    longint t0 = env.cyc;
    fill_page(0, blk, 0, 3);
    r = mk_read(0, 2'b01, blk, 3, smask_of(2'b01, 1'b0));
    env.issue(r);
    while (!r.done && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    if (!r.done) env.err($sformatf("%s: the read of die 0 did not complete", what));
  endtask

  virtual task body();
    idn_chan_op_rec p, s, x;
    idn_pkg::idn_smask_t sm;
    logic [7:0] c80 = ctl.opt[IDN_OPT_PROG_1].code;
    logic [7:0] c30 = ctl.opt[IDN_OPT_READ_2].code;
    longint t;
    longint t0;
    int unsigned cnt0;
    int unsigned ns0;
    ctl.opt[IDN_OPT_SUSPEND] = '{en: 1'b1, code: 8'h61};
    ctl.opt[IDN_OPT_RESUME] = '{en: 1'b1, code: 8'hD1};
    ctl.susp_en = 1'b1;
    ctl.susp_min_run = 100;
    ctl.tim[IDN_TIM_WB] = 40;
    fast_dies(100, 400, 400);
    ctl.tim[IDN_TIM_POLL_R] = 300;
    apply();
    env.phy.chk_susp = 1'b1;
    env.max_out = 3;
    fork
      watch();
    join_none
    sm = '0;
    sm[0] = 1'b1;

    // 1. Die 1's data output holds the bus after die 0's program data input.
    fill_page(1, 40, 0, 1);
    fill_page(1, 40, 1, 1);
    x = mk_read(1, 2'b11, 40, 1, smask_of(2'b11, 1'b0));
    env.issue(x);
    wait_cmd(1, c30, 20000, t);
    if (t < 0) begin
      env.err("phase 1: no 30h of die 1");
      return;
    end
    // Die 0's program starts while die 1 waits for its first check (POLL_FIRST_R), so die
    // 1's data output is granted at the end of die 0's data input.
    repeat (150) @(negedge env.vif.clk);
    p = mk_prog(0, 2'b01, 41, 0, sm);
    env.issue(p);
    wait_cmd(0, c80, 20000, t);
    if (t < 0) begin
      env.err("phase 1: no 80h of die 0");
      return;
    end
    repeat (ctl.susp_min_run) @(negedge env.vif.clk);
    s = mk_susp(p);
    cnt0 = env.phy.die[1].n_dout_data;
    ns0 = env.phy.die[0].n_susp;
    env.issue(s);
    finish_phase("phase 1", p, s, 1'b0, cnt0, ns0);
    if (x.n_dd != 1) env.err("phase 1: die 1's read did not complete");
    read_after("phase 1", 41);

    // 2. Die 1's program data input holds the bus after die 0's.
    p = mk_prog(0, 2'b01, 42, 0, sm);
    env.issue(p);
    wait_cmd(0, c80, 20000, t);
    if (t < 0) begin
      env.err("phase 2: no 80h of die 0");
      return;
    end
    x = mk_prog(1, 2'b11, 43, 0, smask_of(2'b11, 1'b0));
    cnt0 = env.phy.die[1].n_din_prog;
    env.issue(x);
    repeat (ctl.susp_min_run) @(negedge env.vif.clk);
    s   = mk_susp(p);
    ns0 = env.phy.die[0].n_susp;
    env.issue(s);
    finish_phase("phase 2", p, s, 1'b1, cnt0, ns0);
    if (x.n_od != 1) env.err("phase 2: die 1's program did not complete");
    read_after("phase 2", 42);

    // 3. Erase of die 0 started between two sectors of die 1's data output.
    fill_page(1, 44, 0, 1);
    fill_page(1, 44, 1, 1);
    fill_page(0, 45, 0, 0);
    x = mk_read(1, 2'b11, 44, 1, smask_of(2'b11, 1'b0));
    cnt0 = env.phy.die[1].n_dout_data;
    env.issue(x);
    t0 = env.cyc;
    while (env.phy.die[1].n_dout_data == cnt0 && env.cyc - t0 < 20000) @(negedge env.vif.clk);
    if (env.phy.die[1].n_dout_data == cnt0) begin
      env.err("phase 3: no data output of die 1");
      return;
    end
    p = mk(IDN_NOP_ERASE, 0, 2'b01, 45);
    env.issue(p);
    s   = mk_susp(p);
    ns0 = env.phy.die[0].n_susp;
    env.issue(s);
    finish_phase("phase 3", p, s, 1'b0, cnt0, ns0);
    if (x.n_dd != 1) env.err("phase 3: die 1's read did not complete");
    idn_nand_log::info("chan", $sformatf(
                       "susp_drop: %0d 61h commands to die 0, %0d suspend commands checked",
                       n61,
                       env.phy.n_susp_chk
                       ));
  endtask
endclass

// idn_test_susp_wb: a program suspend only in the die's busy phase (sequencer chapter: the
// die must be in the busy phase of a program or erase; a pending suspend waits until it is
// in its busy phase between status reads; interfaces chapter: T_WB is last command beat to
// R/B# or status valid). CTRL.SUSP_EN with SUSPEND 61h and RESUME D1h enabled, SUSP_CTRL
// minimum run 100, T_WB 40, die tPROG 15,000; every die pulls R/B# low exactly T_WB cycles
// after a busy command (PHY model rb_fall_dly), and the PHY model checks every suspend
// command (chk_susp): no earlier than T_WB plus the R/B# synchronizer latency after the
// die's confirm, and only with the die's synchronized R/B# low. Per round a single-plane
// program of two sectors; a read of the same die posted DLY cycles after the program's
// 80h, during its data input. The read completes before the program, the program is
// suspended on the die and resumed (die counters, command log) and reads back right.
class idn_test_susp_wb extends idn_test_suspend;
  localparam logic [7:0] OP_SUSP_W = 8'h61;
  localparam logic [7:0] OP_RES_W = 8'hD1;
  localparam logic [7:0] OP_PROG1 = 8'h80;
  localparam logic [7:0] OP_PROG2 = 8'h10;
  localparam int unsigned MIN_RUN_W = 100;
  localparam int unsigned T_WB = 40;
  localparam int unsigned T_PROG = 15000;
  localparam logic [31:0] SMASK = 32'h0000_0003;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.set_watchdog(1_000_000);
  endfunction

  task round(int unsigned blk, int unsigned dly);
    idn_nand_pkg::idn_nand_die d = env.refm.die[0];
    idn_cmd p, r;
    longint t0, t80, t10, ts;
    int unsigned ns0 = d.n_susp;
    int unsigned nr0 = d.n_resume;
    int unsigned t = CFG.T_MIN;
    t0 = env.evif.ccyc;
    p  = mk(IDN_OPC_PROGRAM, 0, 2'b01, blk, 0, SMASK, t);
    env.fw.submit(p, 1);
    idn_nand_ops::wait_op(env, d, OP_PROG1, t0, 100000, t80);
    if (t80 < 0) begin
      idn_env_log::err("test", "no program command on the die");
      return;
    end
    env.wait_core(dly);
    r = mk(IDN_OPC_READ, 0, 2'b01, 90, 0, '0, t);
    env.fw.submit(r, 0);
    wait_done(r);
    if (p.done) idn_env_log::err("test", "the program completed before the read that suspends it");
    wait_done(p);
    t10 = idn_nand_ops::first_op(d, OP_PROG2, t80);
    ts  = idn_nand_ops::first_op(d, OP_SUSP_W, t80);
    idn_env_log::info("test", $sformatf(
                      "round blk %0d read %0d cycles after 80h: 80h %0d, 10h %0d, 61h %0d %s %0d",
                      blk,
                      dly,
                      t80,
                      t10,
                      ts,
                      "(after the confirm)",
                      (ts >= 0 && t10 >= 0) ? ts - t10 : -1
                      ));
    if (ts < 0) idn_env_log::err("test", "no suspend command for the read");
    if (d.n_susp == ns0) idn_env_log::err("test", "the program was never suspended on the die");
    if (d.n_resume == nr0) idn_env_log::err("test", "the program was never resumed on the die");
    r = mk(IDN_OPC_READ, 0, 2'b01, blk, 0, '0, t);
    do_cmd(r, 1);
  endtask

  task body();
    idn_cmd w;
    int unsigned n0;
    int unsigned dly[3] = '{50, 150, 250};
    foreach (env.phy[c]) begin
      env.phy[c].rb_fall_dly = T_WB;
      env.phy[c].chk_susp = 1;
    end
    fast_nand(800, 2000, 4000);
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_SUSPEND), {23'd0, 1'b1, OP_SUSP_W});
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RESUME), {23'd0, 1'b1, OP_RES_W});
    env.regs.write(idn_reg_model::CTRL, env.regs.get(idn_reg_model::CTRL
                   ) | 32'(1 << idn_reg_model::CTRL_SUSP_EN));
    env.regs.write(idn_reg_model::SUSP_CTRL, {4'd0, 4'd2, 24'(MIN_RUN_W)});
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_WB), T_WB);
    env.sync_ctl();
    w = mk(IDN_OPC_PROGRAM, 0, 2'b01, 90, 0, '0, CFG.T_MIN);
    do_cmd(w, 0);
    env.set_die_times(800, T_PROG, 30000);
    n0 = env.phy[0].n_susp_chk;
    foreach (dly[k]) round(91 + k, dly[k]);
    idn_env_log::info("test", $sformatf(
                      "%0d suspend commands checked by the PHY model", env.phy[0].n_susp_chk - n0));
  endtask
endclass

// idn_test_abort_cut: an aborted program, then an aborted erase, that reached the die and
// is then cut by a channel reset (architecture chapter, Errors and recovery: a program past
// its confirm finishes and reports its real status; interrupted programs and erases
// complete RESET_ABORT; sequencer chapter: programs and erases are not cut by an abort).
// Channel 0; POLL_FIRST_P and POLL_FIRST_E 8,000, TMO read 6,000, die tPROG 1,000, tBERS
// 4,000. Each phase: die 1's read hangs after 30h; 300 cycles later a four-sector program
// (an erase) of die 0 is posted and aborted in the cycle its 80h (its D0h) is seen on the
// die; the program's data input runs to 10h; the array finishes before die 1's timeout
// resets the channel, which comes before die 0's first status poll. Expected: the program
// (erase) completes RESET_ABORT (the page or block in doubt), or its real status (OK) when
// a status poll of die 0 came between its confirm and the reset; never ABORTED once its
// confirm reached the die. The read completes TIMEOUT with CH_RESET and ERR_LOG naming it;
// every slot free; then both dies serve a program and a read. A phase that misses its case
// (no confirm before the reset) fails.
class idn_test_abort_cut extends idn_test_timeout;
  localparam logic [7:0] OP_PROG1 = 8'h80;
  localparam logic [7:0] OP_PROG2 = 8'h10;
  localparam logic [7:0] OP_READ2 = 8'h30;
  localparam logic [7:0] OP_RST = 8'hFF;
  localparam logic [7:0] OP_ST = 8'h70;
  localparam logic [7:0] OP_STEN = 8'h78;
  localparam logic [7:0] OP_ERASE1 = 8'h60;
  localparam logic [7:0] OP_ERASE2 = 8'hD0;
  localparam logic [31:0] SMASK = 32'h0000_000F;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;
    env.cfg.fixed_lat_cyc = 20;
    env.set_watchdog(600_000);
  endfunction

  task body();
    idn_nand_pkg::idn_nand_die x0 = env.refm.die[0];
    idn_nand_pkg::idn_nand_die x1 = env.refm.die[1];
    idn_cmd rh, p, r;
    longint t0, t30, t80, t10, t_rst, t_poll, t_pa, t_pb;
    idn_status_e st;
    int unsigned t = CFG.T_MIN;
    env.sb.expect_err_irq = 1000;  // CH_RESET after the timeout
    fast_nand(800, 1000, 4000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_P), 8000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_E), 8000);
    set_tmo(IDN_TMO_READ, 6000);
    set_tmo(IDN_TMO_PROG, 40000);
    env.sync_ctl();
    env.fw.err_irq_seen = 0;
    t0 = env.evif.ccyc;
    x1.hang_read = 1;
    rh = mk(IDN_OPC_READ, 1, 2'b01, 22, 0, '0, t);
    env.fw.submit(rh, 0);
    expect_any(rh, IDN_ST_TIMEOUT, IDN_ST_TIMEOUT);
    idn_nand_ops::wait_op(env, x1, OP_READ2, t0, 100000, t30);
    if (t30 < 0) begin
      idn_env_log::err("test", "no read confirm on die 1");
      env.finish();
    end
    while (env.evif.ccyc < t30 + 300) @(negedge env.evif.clk_core);
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 23, 0, SMASK, t);
    env.fw.submit(p, 1);
    expect_any(p, IDN_ST_RESET_ABORT, IDN_ST_OK);  // page in doubt
    idn_nand_ops::wait_op(env, x0, OP_PROG1, t30, 100000, t80);
    if (t80 < 0) begin
      idn_env_log::err("test", "no program command on die 0");
      env.finish();
    end
    env.fw.abort(p.tag);
    wait_done(rh);
    wait_done(p);
    env.fw.wait_idle();
    st = idn_status_e'(p.cpl[1]);
    t10 = idn_nand_ops::first_op(x0, OP_PROG2, t80);
    t_rst = idn_nand_ops::first_op(x0, OP_RST, t80);
    t_pa = idn_nand_ops::first_op(x0, OP_ST, t10, t_rst);
    t_pb = idn_nand_ops::first_op(x0, OP_STEN, t10, t_rst);
    t_poll = (t_pa >= 0 && (t_pb < 0 || t_pa < t_pb)) ? t_pa : t_pb;
    idn_env_log::info("test", $sformatf(
                      "read 30h %0d, program 80h %0d, 10h %0d, first poll %0d, FFh %0d: %s %s",
                      t30,
                      t80,
                      t10,
                      t_poll,
                      t_rst,
                      "program",
                      st.name()
                      ));
    if (t10 < 0 || t_rst < 0 || t10 > t_rst)
      idn_env_log::err("test", "the program's confirm did not reach the die before the reset");
    else if (st == IDN_ST_ABORTED)
      idn_env_log::err(
          "test", $sformatf(
          "%s: ABORTED after its confirm reached the die at %0d (reset at %0d)", p.str(), t10, t_rst
          ));
    else if (t_poll < 0 && st != IDN_ST_RESET_ABORT)
      idn_env_log::err(
          "test", $sformatf(
          "%s: %s, RESET_ABORT expected (cut by the reset before any poll)", p.str(), st.name()));
    else if (t_poll >= 0 && st != IDN_ST_OK)
      idn_env_log::err(
          "test", $sformatf(
          "%s: %s, OK expected (polled at %0d before the reset)", p.str(), st.name(), t_poll));
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", "no error interrupt with CH_RESET");
    chk_err_log(1, rh.tag);
    chk_free("after the reset");
    erase_phase();
    // Both dies program and read again.
    for (int d = 0; d < 2; d++) begin
      p = mk(IDN_OPC_PROGRAM, d, 2'b01, 24, 0, '0, t);
      do_cmd(p, d);
      r = mk(IDN_OPC_READ, d, 2'b01, 24, 0, '0, t);
      do_cmd(r, d);
    end
    chk_free("at the end");
  endtask
  // The erase phase: die 1's read hangs again; an erase of die 0 is aborted once its D0h
  // reached the die and is cut by die 1's timeout reset before any status poll of die 0.
  task erase_phase();
    idn_nand_pkg::idn_nand_die x0 = env.refm.die[0];
    idn_nand_pkg::idn_nand_die x1 = env.refm.die[1];
    idn_cmd rh, e;
    longint t0, t30, t60, td0, t_rst, t_poll, t_pa, t_pb;
    idn_status_e st;
    int unsigned t = CFG.T_MIN;
    env.fw.err_irq_seen = 0;
    t0 = env.evif.ccyc;
    x1.hang_read = 1;
    rh = mk(IDN_OPC_READ, 1, 2'b01, 25, 0, '0, t);
    env.fw.submit(rh, 0);
    expect_any(rh, IDN_ST_TIMEOUT, IDN_ST_TIMEOUT);
    idn_nand_ops::wait_op(env, x1, OP_READ2, t0, 100000, t30);
    if (t30 < 0) begin
      idn_env_log::err("test", "erase phase: no read confirm on die 1");
      env.finish();
    end
    while (env.evif.ccyc < t30 + 300) @(negedge env.evif.clk_core);
    e = mk(IDN_OPC_ERASE, 0, 2'b01, 26, 0);
    env.fw.submit(e, 1);
    expect_any(e, IDN_ST_RESET_ABORT, IDN_ST_OK);  // block in doubt
    idn_nand_ops::wait_op(env, x0, OP_ERASE2, t30, 100000, td0);
    if (td0 < 0) begin
      idn_env_log::err("test", "erase phase: no erase confirm on die 0");
      env.finish();
    end
    env.fw.abort(e.tag);
    wait_done(rh);
    wait_done(e);
    env.fw.wait_idle();
    st = idn_status_e'(e.cpl[1]);
    t60 = idn_nand_ops::first_op(x0, OP_ERASE1, t30);
    t_rst = idn_nand_ops::first_op(x0, OP_RST, t30);
    t_pa = idn_nand_ops::first_op(x0, OP_ST, td0, t_rst);
    t_pb = idn_nand_ops::first_op(x0, OP_STEN, td0, t_rst);
    t_poll = (t_pa >= 0 && (t_pb < 0 || t_pa < t_pb)) ? t_pa : t_pb;
    idn_env_log::info("test", $sformatf(
                      "read 30h %0d, erase 60h %0d, D0h %0d, first poll %0d, FFh %0d: %s %s",
                      t30,
                      t60,
                      td0,
                      t_poll,
                      t_rst,
                      "erase",
                      st.name()
                      ));
    if (t_rst < 0 || td0 > t_rst)
      idn_env_log::err("test", "the erase's confirm did not reach the die before the reset");
    else if (st == IDN_ST_ABORTED)
      idn_env_log::err(
          "test", $sformatf(
          "%s: ABORTED after its confirm reached the die at %0d (reset at %0d)", e.str(), td0, t_rst
          ));
    else if (t_poll < 0 && st != IDN_ST_RESET_ABORT)
      idn_env_log::err(
          "test", $sformatf(
          "%s: %s, RESET_ABORT expected (cut by the reset before any poll)", e.str(), st.name()));
    else if (t_poll >= 0 && st != IDN_ST_OK)
      idn_env_log::err(
          "test", $sformatf(
          "%s: %s, OK expected (polled at %0d before the reset)", e.str(), st.name(), t_poll));
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", "erase phase: no error interrupt with CH_RESET");
    chk_err_log(1, rh.tag);
    chk_free("after the erase phase's reset");
  endtask
endclass

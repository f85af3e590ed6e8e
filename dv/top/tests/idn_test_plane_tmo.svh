// idn_test_plane_tmo: a die that stays busy after the first plane's confirm of a two-plane
// operation is timed out (registers chapter, Timeouts: an operation still busy after its
// limit completes with TIMEOUT and resets its channel). Read phase: TMO read 6,000, a
// two-plane read of die 0 of channel 0 whose die answers 00h addr 32h by pulling R/B# low
// until a reset (die model hang_plane); two reads of die 1 of the channel are posted after
// the 32h. Program phase, likewise: TMO program 8,000, a two-plane program whose die stays
// busy after 80h addr data 11h. Each phase: the hung command completes TIMEOUT within the
// limit plus PH_SLACK cycles of its 32h or 11h (else the phase fails at WAIT_MAX cycles),
// CH_RESET on the error interrupt with ERR_LOG0/1 naming the die timeout and the tag, an
// FFh on the hung die, the reads of die 1 complete with their data (issued again when the
// reset cut them), every buffer slot free; then both dies program and read again.
class idn_test_plane_tmo extends idn_test_timeout;
  localparam int unsigned TMO_RD = 6000;
  localparam int unsigned TMO_PG = 8000;
  localparam longint PH_SLACK = 10000;  // reset of the channel and the completion write
  localparam longint WAIT_MAX = 30000;
  localparam logic [7:0] OP_RD_PL = 8'h32;
  localparam logic [7:0] OP_PG_PL = 8'h11;
  localparam logic [7:0] OP_RST = 8'hFF;
  int unsigned t;
  int unsigned d1;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;
    env.cfg.fixed_lat_cyc = 20;
    env.set_watchdog(1_000_000);
  endfunction

  task phase(bit prog);
    idn_nand_pkg::idn_nand_die x0 = env.phy[0].die[0];
    idn_cmd h, r[2];
    longint t0, t_conf, t_rst;
    int unsigned tmo = prog ? TMO_PG : TMO_RD;
    string what = prog ? "two-plane program" : "two-plane read";
    idn_status_e st;
    env.fw.err_irq_seen = 0;
    t0 = env.evif.ccyc;
    x0.hang_plane = 1;
    h = mk(prog ? IDN_OPC_PROGRAM : IDN_OPC_READ, 0, 2'b11, prog ? 31 : 30, 0, '0, t);
    env.fw.submit(h, 0);
    expect_any(h, IDN_ST_TIMEOUT, IDN_ST_TIMEOUT);
    idn_nand_ops::wait_op(env, x0, prog ? OP_PG_PL : OP_RD_PL, t0, 200000, t_conf);
    if (t_conf < 0) begin
      idn_env_log::err("test", $sformatf("%s: no first-plane confirm on the die", what));
      env.finish();
    end
    // Later commands of the channel: reads of the other die.
    foreach (r[j]) begin
      r[j] = mk(IDN_OPC_READ, d1, 2'b11, 21, j, '0, t);
      env.fw.submit(r[j], 1 + j);
    end
    while (!h.done && env.evif.ccyc - t_conf < WAIT_MAX) @(negedge env.evif.clk_core);
    if (!h.done) begin
      idn_env_log::err("test", $sformatf(
                       "%s: no completion %0d cycles after its first-plane confirm at %0d %s %0d",
                       what,
                       WAIT_MAX,
                       t_conf,
                       "(TIMEOUT expected within the limit), limit",
                       tmo
                       ));
      env.finish();
    end
    st = idn_status_e'(h.cpl[1]);
    idn_env_log::info("test", $sformatf(
                      "%s: confirm %0d, completion %0d (%0d cycles), status %s",
                      what,
                      t_conf,
                      h.cpl_cyc,
                      h.cpl_cyc - t_conf,
                      st.name()
                      ));
    if (h.cpl_cyc - t_conf > longint'(tmo) + PH_SLACK)
      idn_env_log::err("test", $sformatf(
                       "%s: completed %0d cycles after its confirm, limit %0d plus %0d",
                       what,
                       h.cpl_cyc - t_conf,
                       tmo,
                       PH_SLACK
                       ));
    foreach (r[j]) wait_done(r[j], 200000);
    env.fw.wait_idle();
    t_rst = idn_nand_ops::first_op(x0, OP_RST, t_conf);
    if (t_rst < 0) idn_env_log::err("test", $sformatf("%s: no reset command on the die", what));
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
      idn_env_log::err("test", $sformatf("%s: no error interrupt with CH_RESET", what));
    chk_err_log(0, h.tag);
    chk_free(what);
  endtask

  task body();
    idn_cmd p, r;
    t = CFG.T_MIN;
    d1 = (DPC > 1) ? 1 : 0;
    env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout
    fast_nand(800, 2000, 4000);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
    set_tmo(IDN_TMO_READ, TMO_RD);
    set_tmo(IDN_TMO_PROG, TMO_PG);
    env.sync_ctl();
    for (int j = 0; j < 2; j++) begin
      p = mk(IDN_OPC_PROGRAM, d1, 2'b11, 21, j, '0, t);
      do_cmd(p, 0);
    end
    phase(0);
    phase(1);
    // Both dies program and read again.
    for (int d = 0; d < 2; d++) begin
      int unsigned die = d ? d1 : 0;
      p = mk(IDN_OPC_PROGRAM, die, 2'b11, 32, 0, '0, t);
      do_cmd(p, d);
      r = mk(IDN_OPC_READ, die, 2'b11, 32, 0, '0, t);
      do_cmd(r, d);
    end
    chk_free("at the end");
  endtask
endclass

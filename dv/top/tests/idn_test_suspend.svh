// idn_test_suspend: read priority and program/erase suspend.
// Priority (suspend off): three programs to one die are queued with their data fetched,
// then a read of that die: the read is handed to the channel before the programs that were
// still queued (operation order at the scheduler-channel boundary, unit probe).
// Suspend (suspend and resume opcodes programmed, CTRL.SUSP_EN, SUSP_CTRL with a minimum
// run time and a limit of two suspends per operation): a read arriving during a long
// program suspends it, but not before the minimum run time since the program was issued;
// the read completes first with its data, the program resumes (resume command in the die's
// command log) and reads back right. Four reads spread over one program suspend it at most
// twice. A read during an erase suspends the erase; the erased page then reads as erased.
class idn_test_suspend extends idn_test_base;
  localparam logic [7:0] OP_SUSP = 8'h61;
  localparam logic [7:0] OP_RES = 8'hD2;
  localparam int unsigned MIN_RUN = 1500;
  localparam int unsigned SUSP_MAX = 2;

  function new(idn_env env);
    super.new(env);
  endfunction

  // First operation handshake of a tag of the given kind at the channel (-1: none).
  function longint op_cyc(int unsigned tag, idn_nop_e kind, longint from = 0);
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.what == 0 && e.kind == int'(kind) && e.cyc >= from && (e.tag0 == tag || e.tag1 == tag))
        return e.cyc;
    end
    return -1;
  endfunction

  function int unsigned n_op(idn_nand_pkg::idn_nand_die d, logic [7:0] op, longint from,
                             longint to);
    int unsigned n = 0;
    foreach (d.cmd_log[j])
    if (d.cmd_log[j].op == op && d.cmd_log[j].cyc >= from && d.cmd_log[j].cyc <= to) n++;
    return n;
  endfunction

  task priority_phase();
    int unsigned die = NUM_DIES - 1;
    idn_cmd p[3], r, w;
    longint tr, tk;
    int unsigned ch = die / DPC;
    int unsigned ld = die % DPC;
    int unsigned t = CFG.T_MIN;
    w = mk(IDN_OPC_PROGRAM, die, 2'b01, 80, 0, '0, t);
    do_cmd(w, 0);
    idn_unit_probe::chev.delete();
    foreach (p[j]) begin
      p[j] = mk(IDN_OPC_PROGRAM, die, 2'b01, 81 + j, 0, '0, t);
      env.fw.submit(p[j], 1);
    end
    env.wait_core(3000);  // data fetched, the first program on the die
    r = mk(IDN_OPC_READ, die, 2'b01, 80, 0, '0, t);
    env.fw.submit(r, 2);
    wait_done(r);
    foreach (p[j]) wait_done(p[j]);
    tr = op_cyc(r.tag, IDN_NOP_READ);
    tk = -1;
    foreach (idn_unit_probe::chev[j])
      if (idn_unit_probe::chev[j].what == 2 && idn_unit_probe::chev[j].tag0 == r.tag)
        tk = idn_unit_probe::chev[j].cyc;
    if (tr < 0 || tk < 0) idn_env_log::err("test", "read priority: read not seen at the probe");
    // A program handed over after the read was accepted (plus its reservation time) and
    // before the read breaks the priority, unless it was owed as a cache follower.
    else begin
      bit prev_cache = 0;
      foreach (idn_unit_probe::chev[j]) begin
        idn_unit_probe::chev_t o = idn_unit_probe::chev[j];
        if (o.what != 0 || o.ch != ch || o.ldie != ld) continue;
        if (o.kind == int'(IDN_NOP_PROGRAM) && o.cyc > tk + 300 && o.cyc < tr && !prev_cache)
          idn_env_log::err("test", $sformatf(
                           "read priority: program tag %0d handed over at %0d, read at %0d %s %0d",
                           o.tag0,
                           o.cyc,
                           tr,
                           "accepted by the scheduler at",
                           tk
                           ));
        prev_cache = o.cache;
      end
    end
    idn_env_log::info("test", $sformatf(
                      "priority: programs at %0d %0d %0d, read at %0d",
                      op_cyc(
                          p[0].tag, IDN_NOP_PROGRAM
                      ),
                      op_cyc(
                          p[1].tag, IDN_NOP_PROGRAM
                      ),
                      op_cyc(
                          p[2].tag, IDN_NOP_PROGRAM
                      ),
                      tr
                      ));
  endtask

  task susp_phase();
    idn_nand_pkg::idn_nand_die d = env.refm.die[0];
    idn_cmd w, p, r, e, rs[4];
    longint tp, ts, t0;
    int unsigned t = CFG.T_MIN;
    int unsigned ns;
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_SUSPEND), {23'd0, 1'b1, OP_SUSP});
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RESUME), {23'd0, 1'b1, OP_RES});
    env.regs.write(idn_reg_model::CTRL, env.regs.get(idn_reg_model::CTRL
                   ) | 32'(1 << idn_reg_model::CTRL_SUSP_EN));
    env.regs.write(idn_reg_model::SUSP_CTRL, {4'd0, 4'(SUSP_MAX), 24'(MIN_RUN)});
    env.sync_ctl();
    env.set_die_times(800, 20000, 30000);
    w = mk(IDN_OPC_PROGRAM, 0, 2'b01, 90, 0, '0, t);
    do_cmd(w, 0);
    // One read during a program, right after the program starts.
    idn_unit_probe::chev.delete();
    d.cmd_log.delete();
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 91, 0, '0, t);
    env.fw.submit(p, 1);
    while (op_cyc(p.tag, IDN_NOP_PROGRAM) < 0) @(negedge env.evif.clk_core);
    tp = op_cyc(p.tag, IDN_NOP_PROGRAM);
    env.wait_core(200);
    r = mk(IDN_OPC_READ, 0, 2'b01, 90, 0, '0, t);
    env.fw.submit(r, 0);
    wait_done(r);
    if (p.done) idn_env_log::err("test", "the program completed before the read that suspends it");
    wait_done(p);
    ts = op_cyc(p.tag, IDN_NOP_SUSPEND);
    if (ts >= 0) env.cov.sample_event(idn_cov::EV_SUSP_PROG);
    if (ts < 0) idn_env_log::err("test", "no suspend of the program for a read");
    else if (ts - tp < MIN_RUN)
      idn_env_log::err(
          "test", $sformatf(
          "suspend %0d cycles after the program was issued, minimum run %0d", ts - tp, MIN_RUN));
    if (n_op(d, OP_SUSP, 0, p.cpl_cyc) == 0 || n_op(d, OP_RES, 0, p.cpl_cyc) == 0)
      idn_env_log::err("test", "no suspend and resume command on the die");
    if (d.n_susp == 0) idn_env_log::err("test", "the die was never suspended");
    r = mk(IDN_OPC_READ, 0, 2'b01, 91, 0, '0, t);
    do_cmd(r, 1);
    // Suspend limit: four reads spread over one program.
    d.cmd_log.delete();
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 92, 0, '0, t);
    env.fw.submit(p, 1);
    while (op_cyc(p.tag, IDN_NOP_PROGRAM) < 0) @(negedge env.evif.clk_core);
    t0 = env.evif.ccyc;
    foreach (rs[j]) begin
      env.wait_core(MIN_RUN + 1000);
      rs[j] = mk(IDN_OPC_READ, 0, 2'b01, 90, 0, '0, t);
      env.fw.submit(rs[j], 0);
    end
    wait_done(p);
    foreach (rs[j]) wait_done(rs[j]);
    ns = n_op(d, OP_SUSP, t0, p.cpl_cyc);
    idn_env_log::info("test", $sformatf("%0d suspends of one program for four reads", ns));
    if (ns == SUSP_MAX) env.cov.sample_event(idn_cov::EV_SUSP_LIMIT);
    if (ns == 0 || ns > SUSP_MAX)
      idn_env_log::err("test", $sformatf(
                       "%0d suspend commands during one program, 1..%0d expected", ns, SUSP_MAX));
    // Erase suspend.
    d.cmd_log.delete();
    idn_unit_probe::chev.delete();
    e = mk(IDN_OPC_ERASE, 0, 2'b01, 91, 0);
    env.fw.submit(e, 1);
    while (op_cyc(e.tag, IDN_NOP_ERASE) < 0) @(negedge env.evif.clk_core);
    env.wait_core(MIN_RUN + 500);
    r = mk(IDN_OPC_READ, 0, 2'b01, 90, 0, '0, t);
    env.fw.submit(r, 0);
    wait_done(r);
    if (e.done) idn_env_log::err("test", "the erase completed before the read that suspends it");
    wait_done(e);
    if (op_cyc(e.tag, IDN_NOP_SUSPEND) < 0) idn_env_log::err("test", "no suspend of the erase");
    else env.cov.sample_event(idn_cov::EV_SUSP_ERASE);
    r = mk(IDN_OPC_READ, 0, 2'b01, 91, 0, '0, t);
    do_cmd(r, 1);
  endtask

  task body();
    fast_nand(800, 10000, 10000);
    priority_phase();
    susp_phase();
  endtask
endclass

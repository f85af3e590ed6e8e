// idn_test_timing: every NAND timing register changed, with the PHY model checking the bus
// against the new values (T_CS, T_CH, T_CA, T_ADL, T_WHR, T_RHW, T_CCS, T_RR, T_WB; the
// first status poll no earlier than POLL_FIRST_*). Two sets, one above and one below the
// reset values; with each, a two-plane program, a read of single sectors (change column), a
// whole-page read, an erase, set and get features, read ID and a reset run and check.
// Status polling at the programmed first delay and interval (die command log): the first
// status read after a program or erase confirm comes at the first check max(POLL_FIRST_x,
// T_WB + 4) plus a whole number of POLL_INT intervals, at the first check at which the die is
// ready (R/B#-qualified polling), within a small synchronizer and arbitration latency.
class idn_test_timing extends idn_test_base;
  localparam int unsigned LAT = 24;  // R/B# synchronizer, poll arbitration, command beats
  int unsigned n_poll_checked;

  function new(idn_env env);
    super.new(env);
  endfunction

  task set_tim(const ref int unsigned v[IDN_TIM_NUM]);
    for (int i = 0; i < IDN_TIM_NUM; i++) env.regs.write(idn_reg_model::TIM0 + 16'(4 * i), v[i]);
    env.sync_ctl();
  endtask

  // First status command after the confirm op at or after `from` (-1 none).
  function void first_status(idn_nand_pkg::idn_nand_die d, logic [7:0] conf, longint from,
                             output longint tc, output longint ts);
    tc = -1;
    ts = -1;
    foreach (d.cmd_log[j]) begin
      if (d.cmd_log[j].cyc < from) continue;
      if (tc < 0 && d.cmd_log[j].op == conf) tc = d.cmd_log[j].cyc;
      else if (tc >= 0 && (d.cmd_log[j].op == 8'h70 || d.cmd_log[j].op == 8'h78)) begin
        ts = d.cmd_log[j].cyc;
        return;
      end
    end
  endfunction

  task chk_poll(string what, idn_nand_pkg::idn_nand_die d, logic [7:0] conf, longint from,
                int unsigned first_reg, longint busy);
    longint tc, ts, first, k, rem;
    int unsigned pi = env.regs.get(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_I));
    int unsigned wb = env.regs.get(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_WB));
    first_status(d, conf, from, tc, ts);
    if (tc < 0 || ts < 0) begin
      idn_env_log::err("test", $sformatf("%s: confirm or status read not in the command log", what
                       ));
      return;
    end
    first = (first_reg > wb + 4) ? first_reg : wb + 4;
    k = (ts - tc - first) / pi;
    rem = (ts - tc - first) % pi;
    n_poll_checked++;
    idn_env_log::info("test", $sformatf(
                      {
                        "%s: status read %0d cycles after the confirm ",
                        "(first %0d, interval %0d, busy %0d)"
                      },
                      what,
                      ts - tc,
                      first,
                      pi,
                      busy
                      ));
    if (ts - tc < first || rem > LAT)
      idn_env_log::err("test", $sformatf(
                       "%s: status read %0d cycles after the confirm, not first %0d + k * %0d",
                       what,
                       ts - tc,
                       first,
                       pi
                       ));
    // The check before it would already have found the die ready.
    if (k > 0 && first + (k - 1) * pi > busy + LAT)
      idn_env_log::err("test", $sformatf(
                       "%s: status read at check %0d, the die was ready at check %0d",
                       what,
                       k,
                       (busy > first) ? (busy - first + pi - 1) / pi : 0
                       ));
  endtask

  task round(int unsigned blk);
    idn_nand_pkg::idn_nand_die d = env.refm.die[0];
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    int unsigned t = CFG.T_MIN + 2;
    idn_cmd c;
    longint t0;
    t0 = env.evif.ccyc;
    c  = mk(IDN_OPC_PROGRAM, 0, planes, blk, 0, '0, t);
    do_cmd(c, 0);
    chk_poll("program", d, 8'h10, t0, env.regs.get(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_P)),
             d.t_prog);
    env.refm.inject_errors(0, 0, blk, 0, 1, t, t);
    for (int i = 0; i < SPP; i += 2) begin
      c = mk(IDN_OPC_READ, 0, planes, blk, 0, 32'(1) << i, t);
      do_cmd(c, 1);
    end
    c = mk(IDN_OPC_READ, 0, planes, blk, 0, '0, t);
    do_cmd(c, 1);
    t0 = env.evif.ccyc;
    c  = mk(IDN_OPC_ERASE, 0, planes, blk, 0);
    do_cmd(c, 2);
    chk_poll("erase", d, 8'hD0, t0, env.regs.get(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_E)),
             d.t_bers);
    c = mk(IDN_OPC_SET_FEAT, 0, 2'b00, 0, 0);
    c.feat_addr = 8'h10;
    c.sect_mask = 32'h0403_0201 + blk;
    do_cmd(c, 3);
    c = mk(IDN_OPC_GET_FEAT, 0, 2'b00, 0, 0);
    c.feat_addr = 8'h10;
    do_cmd(c, 3);
    c = mk(IDN_OPC_READ_ID, 0, 2'b00, 0, 0);
    do_cmd(c, 3);
    c = mk(IDN_OPC_RESET, 0, 2'b00, 0, 0);
    do_cmd(c, 3);
  endtask

  task body();
    int unsigned hi[IDN_TIM_NUM] = '{
        6,
        90,
        70,
        55,
        110,
        52,
        13,
        14,
        5,
        520,
        700,
        1300,
        5000,
        137,
        1500
    };
    int unsigned lo[IDN_TIM_NUM] = '{
        2,
        24,
        18,
        12,
        26,
        14,
        3,
        3,
        1,
        420,
        2500,
        2100,
        600,
        89,
        1100
    };
    fast_nand(800, 4000, 3000);
    set_tim(hi);
    round(160);
    set_tim(lo);
    round(161);
    if (n_poll_checked != 4)
      idn_env_log::err("test", $sformatf("%0d of 4 polling checks ran", n_poll_checked));
  endtask
endclass

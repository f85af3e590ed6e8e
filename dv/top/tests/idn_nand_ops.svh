// idn_nand_ops: command-log helpers of the top-level tests that time their stimulus from
// the die models: the first command cycle of an opcode after a given cycle, and a wait for
// it with a limit (-1 when it did not come); the last recorded edge at or before a cycle,
// and the sequencer's first-check delay after a busy command (sequencer chapter).
class idn_nand_ops;
  static function longint first_op(idn_nand_pkg::idn_nand_die d, logic [7:0] op, longint from,
                                   longint to = -1);
    foreach (d.cmd_log[j])
    if (d.cmd_log[j].cyc > from && (to < 0 || d.cmd_log[j].cyc <= to) && d.cmd_log[j].op == op)
      return d.cmd_log[j].cyc;
    return -1;
  endfunction

  // Commands of the opcode in the cycles (from, to].
  static function int unsigned n_op(idn_nand_pkg::idn_nand_die d, logic [7:0] op, longint from,
                                    longint to);
    int unsigned n = 0;
    foreach (d.cmd_log[j])
    if (d.cmd_log[j].cyc > from && d.cmd_log[j].cyc <= to && d.cmd_log[j].op == op) n++;
    return n;
  endfunction

  static task wait_op(idn_env env, idn_nand_pkg::idn_nand_die d, logic [7:0] op, longint from,
                      longint limit, output longint t);
    longint t0 = env.evif.ccyc;
    t = -1;
    while (t < 0 && env.evif.ccyc - t0 <= limit) begin
      @(negedge env.evif.clk_core);
      t = first_op(d, op, from);
    end
  endtask

  // Last edge at or before cycle c of a list of edge cycles in order (-1: none).
  static function longint last_le(const ref longint q[$], longint c);
    longint v = -1;
    foreach (q[i]) if (q[i] <= c) v = q[i];
    return v;
  endfunction

  // First check delay of the busy phase after its command c (programmed timings): POLL_FIRST
  // of its kind, at least T_WB plus the four cycles of the R/B# synchronizer.
  static function longint first_delay(idn_pkg::idn_ctl_t t, logic [7:0] c);
    longint v = t.tim[IDN_TIM_POLL_I];
    if (c == t.opt[IDN_OPT_PROG_2].code || c == t.opt[IDN_OPT_PROG_2PLANE].code)
      v = t.tim[IDN_TIM_POLL_P];
    else if (c == t.opt[IDN_OPT_ERASE_2].code) v = t.tim[IDN_TIM_POLL_E];
    else if (c == t.opt[IDN_OPT_RESET].code) v = t.tim[IDN_TIM_RST];
    else if (c == t.opt[IDN_OPT_SET_FEAT].code) v = t.tim[IDN_TIM_FEAT];
    if (v < longint'(t.tim[IDN_TIM_WB]) + 4) v = longint'(t.tim[IDN_TIM_WB]) + 4;
    return v;
  endfunction
endclass

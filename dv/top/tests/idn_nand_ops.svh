// idn_nand_ops: command-log helpers of the top-level tests that time their stimulus from
// the die models: the first command cycle of an opcode after a given cycle, and a wait for
// it with a limit (-1 when it did not come).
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
endclass

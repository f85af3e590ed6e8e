// idn_nand_log: error counter and message helper shared by the NAND models and the channel
// environment. Every protocol, timing or data violation goes through err(); a test fails
// when count() is not zero at its end. Messages past a limit are counted but not printed.
class idn_nand_log;
  static int unsigned n_err = 0;
  static int unsigned max_print = 40;
  static longint cyc = 0;  // cycle of the PHY model, for messages

  static function void err(string who, string msg);
    n_err++;
    if (n_err <= max_print) $display("IDN-NAND ERROR cycle %0d %s: %s", cyc, who, msg);
    if (n_err == max_print + 1) $display("IDN-NAND ERROR further messages suppressed");
  endfunction

  static function void info(string who, string msg);
    $display("IDN-NAND INFO cycle %0d %s: %s", cyc, who, msg);
  endfunction

  static function int unsigned count();
    return n_err;
  endfunction
endclass

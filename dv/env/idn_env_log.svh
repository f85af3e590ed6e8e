// idn_env_log: error counter and messages of the top-level environment. Every check goes
// through err(); a test fails when count() (plus the NAND models' count) is not zero.
class idn_env_log;
  static int unsigned n_err = 0;
  static int unsigned max_print = 50;
  static bit verbose = 0;

  static function void err(string who, string msg);
    n_err++;
    if (n_err <= max_print) $display("IDN-ENV ERROR %0t %s: %s", $time, who, msg);
    if (n_err == max_print + 1) $display("IDN-ENV ERROR further messages suppressed");
  endfunction

  static function void info(string who, string msg);
    $display("IDN-ENV INFO %0t %s: %s", $time, who, msg);
  endfunction

  static function void dbg(string who, string msg);
    if (verbose) $display("IDN-ENV DEBUG %0t %s: %s", $time, who, msg);
  endfunction

  static function int unsigned count();
    return n_err;
  endfunction
endclass

// cells_test_ctrl: pass/fail reporting, seeding and the cycle watchdog of the cell tests.
// Function: reads +name and +seed, seeds $urandom, counts errors and prints the single
//   IDN-TEST PASS/FAIL line. Used by every common-cell testbench.
class cells_test_ctrl;
  static string       name   = "cells_unnamed";
  static int unsigned seed   = 1;
  static int unsigned errors = 0;

  static function void start(string default_name);
    name = default_name;
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("%s: seed %0d", name, seed);
  endfunction

  static function void error(string msg);
    errors++;
    $display("%s: ERROR at %0t: %s", name, $time, msg);
  endfunction

  static function void fail(string reason);
    $display("IDN-TEST FAIL %s %s", name, reason);
    $fatal(1, reason);
  endfunction

  // Ends the test: PASS only without errors.
  static function void finish();
    if (errors != 0) begin
      fail($sformatf("%0d errors", errors));
    end
    $display("IDN-TEST PASS %s", name);
    $finish;
  endfunction

  // Random number in [lo, hi].
  static function int unsigned urange(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction
endclass

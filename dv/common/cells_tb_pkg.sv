// cells_tb_pkg: shared classes of the common-cell testbenches.
// Function: test control (names, seeds, pass/fail) and an in-order scoreboard.
package cells_tb_pkg;
  `include "cells_test_ctrl.svh"
  `include "cells_scoreboard.svh"
endpackage

// xor_sb: failure reporting of the XOR engine bench.
// Function: fail() prints the test's failure line and stops the simulation; note() prints a
//   measured figure in a fixed format.
class xor_sb;
  string name;

  function new(string name);
    this.name = name;
  endfunction

  function void fail(string reason);
    $display("IDN-TEST FAIL %s %s", name, reason);
    $fatal(1, reason);
  endfunction

  function void note(string what);
    $display("IDN-FIGURE %s %s", name, what);
  endfunction
endclass

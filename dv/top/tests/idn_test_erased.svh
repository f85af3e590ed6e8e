// idn_test_erased: erased sectors. A never-programmed two-plane page reads OK with every
// sector in the erased mask and all ones in host memory, also with a few bit errors (at or
// below ERASED_THRESH). A page programmed on plane 0 only, read on both planes, returns the
// data of plane 0 and erased sectors on plane 1.
class idn_test_erased extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    idn_cmd c;
    int unsigned t = CFG.T_MIN;
    for (int i = 0; i < SPP; i += 2) env.refm.inject_errors(0, 1, 4, 2, i, 3 + i, t);
    c = mk(IDN_OPC_READ, 0, 2'b11, 4, 2, '0, t);
    do_cmd(c, 0);
    c = mk(IDN_OPC_PROGRAM, 0, 2'b01, 4, 3, '0, t);
    do_cmd(c, 0);
    c = mk(IDN_OPC_READ, 0, 2'b11, 4, 3, '0, t);
    do_cmd(c, 0);
  endtask
endclass

// idn_test_raw: raw program and raw read of a two-plane page at t (area A(t) per sector,
// host stride A(t) rounded up to 64 bytes): the die holds the host bytes as they are at
// column i*A(t) (no scrambler, CRC or parity), and a raw read returns them, with injected
// bit errors left uncorrected.
class idn_test_raw extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    int unsigned t = CFG.T_MAX;
    idn_cmd c;
    c = mk(IDN_OPC_RAW_PROGRAM, 0, 2'b11, 12, 0, '0, t);
    do_cmd(c, 3);
    env.refm.inject_errors(0, 1, 12, 0, 1, 5, t);
    c = mk(IDN_OPC_RAW_READ, 0, 2'b11, 12, 0, '0, t);
    do_cmd(c, 3);
  endtask
endclass

// idn_test_status_fail: program and erase status failures (+mode=prog or +mode=erase).
// prog: a two-plane program whose plane 1 reports FAIL completes PROG_FAIL with plane mask
// 10b, plane 0 reads back; a one-plane program with FAIL completes PROG_FAIL 01b. erase: a
// two-plane erase whose plane 0 reports FAIL completes ERASE_FAIL with 01b; a retried erase
// passes and the page reads as erased. No retry of a failed program or erase.
class idn_test_status_fail extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    string mode;
    int unsigned t = CFG.T_MIN + 1;
    int unsigned d = NUM_DIES > 2 ? 2 : 0;
    idn_cmd c;
    if (!$value$plusargs("mode=%s", mode)) mode = "prog";
    if (mode == "prog") begin
      env.refm.inject_prog_fail(d, 1);
      c = mk(IDN_OPC_PROGRAM, d, 2'b11, 9, 1, '0, t);
      do_cmd(c, 0);
      c = mk(IDN_OPC_READ, d, 2'b01, 9, 1, '0, t);
      do_cmd(c, 0);
      env.refm.inject_prog_fail(d, 0);
      c = mk(IDN_OPC_PROGRAM, d, 2'b01, 9, 2, '0, t);
      do_cmd(c, 1);
      c = mk(IDN_OPC_PROGRAM, d, 2'b01, 9, 3, '0, t);
      do_cmd(c, 1);
      c = mk(IDN_OPC_READ, d, 2'b01, 9, 3, '0, t);
      do_cmd(c, 1);
    end else begin
      c = mk(IDN_OPC_PROGRAM, d, 2'b11, 11, 0, '0, t);
      do_cmd(c, 2);
      env.refm.inject_erase_fail(d, 0);
      c = mk(IDN_OPC_ERASE, d, 2'b11, 11, 0);
      do_cmd(c, 2);
      c = mk(IDN_OPC_ERASE, d, 2'b11, 11, 0);
      do_cmd(c, 2);
      c = mk(IDN_OPC_READ, d, 2'b11, 11, 0, '0, t);
      do_cmd(c, 2);
    end
  endtask
endclass

// idn_test_retry: read retry. The read-retry feature address is programmed in the opcode
// table and the retry table holds distinct levels. A sector with t+1 errors that a read at
// the level of table entry first+1 reads right completes OK after two attempts (retries 2);
// the same sector read with one attempt allowed completes UNCORR with retries 1 and is not
// written to host memory. After each sequence the die's read level is the default again.
class idn_test_retry extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  task body();
    localparam logic [7:0] FADDR = 8'h89;
    int unsigned t = CFG.T_MIN;
    logic [31:0] level;
    idn_cmd p, r;
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RETRY_FADDR), {23'd0, 1'b1, FADDR});
    for (int i = 0; i < 16; i++)
      env.regs.write(idn_reg_model::RETRY0 + 16'(4 * i), 32'h1000_0000 + 32'(i * 32'h0101));
    env.regs.write(idn_reg_model::RETRY_DEFAULT, 32'h0000_0000);
    env.sync_ctl();
    level = env.regs.get(idn_reg_model::RETRY0 + 16'(4 * 3));
    p = mk(IDN_OPC_PROGRAM, 0, 2'b01, 8, 0, '0, t);
    do_cmd(p, 0);
    env.refm.inject_errors(0, 0, 8, 0, 1, t + 1, t, 0, 1, level);
    env.refm.inject_errors(0, 0, 8, 0, 0, t, t);
    r = mk(IDN_OPC_READ, 0, 2'b01, 8, 0, '0, t);
    r.retry_ctl = 8'h83;  // enabled, three attempts
    r.retry_first = 8'h02;
    do_cmd(r, 0);
    chk_level();
    r = mk(IDN_OPC_READ, 0, 2'b01, 8, 0, '0, t);
    r.retry_ctl = 8'h81;  // enabled, one attempt at entry 2: not the clearing level
    r.retry_first = 8'h02;
    do_cmd(r, 0);
    chk_level();
  endtask

  function void chk_level();
    logic [31:0] l = env.phy[0].die[0].read_level();
    if (l != env.regs.get(idn_reg_model::RETRY_DEFAULT))
      idn_env_log::err("test", $sformatf("die 0 read level %08h after a retry sequence", l));
  endfunction
endclass

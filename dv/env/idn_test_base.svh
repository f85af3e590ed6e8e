// idn_test_base: base class of the top-level tests. run() configures the knobs, starts
// the environment, resets the block, calls after_reset() (nothing by default: a test that
// reads the block before the firmware writes any register), initializes it, runs the test
// body, waits for every command to complete and prints the verdict. Helpers build read,
// program, erase and small commands.
virtual class idn_test_base;
  idn_env env;
  int unsigned seed;

  function new(idn_env env);
    this.env = env;
  endfunction

  // Knobs before the environment starts.
  virtual function void configure();
  endfunction

  // Between the reset and the firmware's first register write.
  virtual task after_reset();
  endtask

  pure virtual task body();

  task run();
    configure();
    env.start();
    env.reset();
    after_reset();
    env.init();
    body();
    env.fw.wait_idle();
    env.finish();
  endtask

  // Shorter die busy times and first status polls, for tests that run many operations.
  task fast_nand(longint t_r = 800, longint t_prog = 2000, longint t_bers = 4000);
    env.set_die_times(t_r, t_prog, t_bers);
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_R), 32'(t_r / 2));
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_P), 32'(t_prog / 2));
    env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_POLL_E), 32'(t_bers / 2));
    env.sync_ctl();
  endtask

  // All sectors of the planes in the mask.
  static function logic [31:0] full_mask(logic [1:0] planes);
    logic [31:0] m = '0;
    for (int p = 0; p < 2; p++) if (planes[p]) m |= ((32'(1) << SPP) - 1) << (IDN_SPP_MAX * p);
    return m;
  endfunction

  function idn_cmd mk(idn_opc_e opc, int unsigned die, logic [1:0] planes, int unsigned block,
                      int unsigned page, logic [31:0] smask = '0, int unsigned t = CFG.T_MIN);
    idn_cmd c = new();
    c.opc = opc;
    c.die = die;
    c.plane_mask = 8'(planes);
    c.block = block;
    c.page = page;
    c.sect_mask = (smask == 0 && opc inside {IDN_OPC_READ, IDN_OPC_PROGRAM, IDN_OPC_RAW_READ,
                   IDN_OPC_RAW_PROGRAM}) ? full_mask(planes) : smask;
    c.t = t;
    return c;
  endfunction

  // Submit and wait for the completion of one command.
  task do_cmd(idn_cmd c, int unsigned ring = 0);
    env.fw.submit(c, ring);
    wait_done(c);
  endtask

  task wait_done(idn_cmd c, longint limit = 2_000_000);
    longint t0 = env.evif.ccyc;
    while (!c.done) begin
      @(negedge env.evif.clk_core);
      if (env.evif.ccyc - t0 > limit) begin
        idn_env_log::err("test", $sformatf("%s: no completion after %0d core cycles", c.str(), limit
                         ));
        env.finish();
      end
    end
  endtask
endclass

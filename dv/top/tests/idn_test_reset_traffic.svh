// idn_test_reset_traffic: reset under traffic. Programs and reads run on every die; both
// resets assert at a random moment with commands in flight. Afterwards the block is idle
// and reprogrammed from its reset values, every die gets a reset command (dies may have
// been left in the middle of a sequence), and programs and reads on fresh blocks complete
// and check as usual. Pages touched by commands cut by the reset are not checked again.
class idn_test_reset_traffic extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(80);
  endfunction

  task body();
    idn_cmd c;
    int unsigned t = CFG.T_MIN;
    fast_nand();
    for (int d = 0; d < NUM_DIES; d++) begin
      c = mk(IDN_OPC_PROGRAM, d, 2'b01, 30, 0, '0, t);
      env.fw.submit(c, d % 4);
      c = mk(IDN_OPC_READ, d, 2'b10, 30, 1, '0, t);
      env.fw.submit(c, d % 4);
    end
    env.wait_core($urandom_range(6000, 1500));
    // Cut: stop the firmware, reset, forget what was in flight.
    env.fw.stop_reaper = 1;
    env.wait_core(400);
    env.sb.allow_stray = 1;
    env.reset();
    foreach (env.fw.by_tag[tg]) begin
      idn_cmd o = env.fw.by_tag[tg];
      if (o.is_pg()) env.refm.expect_axi_err(o);  // page content unknown
      env.sb.drop_cmd(o);
    end
    idn_env_log::info("test", $sformatf("reset with %0d commands in flight", env.fw.n_outstanding));
    env.init();
    fast_nand();
    env.sb.allow_stray = 0;
    env.fw.stop_reaper = 0;
    for (int d = 0; d < NUM_DIES; d++) begin
      c = mk(IDN_OPC_RESET, d, 2'b00, 0, 0);
      env.fw.submit(c, d % 4);
    end
    env.fw.wait_idle();
    for (int d = 0; d < NUM_DIES; d++) begin
      c = mk(IDN_OPC_PROGRAM, d, 2'b11, 31, 0, '0, CFG.T_MAX);
      env.fw.submit(c, d % 4);
      c = mk(IDN_OPC_READ, d, 2'b11, 31, 0, '0, CFG.T_MAX);
      env.fw.submit(c, d % 4);
    end
  endtask
endclass

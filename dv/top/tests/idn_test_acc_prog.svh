// idn_test_acc_prog: acceptance measurement 4 of the test plan. Datacenter, t = 40:
// sequential two-plane programs (PAGES pages on each of the 32 dies), die tPROG 12,000
// cycles, no AXI back-pressure. Figure: bytes read from AXI (the memory model's count)
// divided by the core cycles from the first doorbell to the last completion; target at
// least 24 bytes/cycle.
class idn_test_acc_prog extends idn_test_base;
  localparam int unsigned PAGES = 3;
  localparam real TARGET = 24.0;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.sq_log2 = 7;
    env.set_watchdog(3_000_000);
  endfunction

  task body();
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    idn_cmd c;
    longint t0, t1, b0;
    real fig;
    fast_nand(4000, 12000, 4000);
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_PROGRAM, d, 2'b11, 60, pg, '0, t);
        env.fw.submit(c, d % 4, -1, 0);
      end
    b0 = env.mem.n_rd_bytes;
    t0 = env.evif.ccyc;
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    env.fw.wait_idle(3_000_000);
    t1  = env.evif.ccyc;
    fig = real'(env.mem.n_rd_bytes - b0) / real'(t1 - t0);
    $display("%s", $sformatf("IDN-MEASURE acc_prog_bw: %0d bytes read from AXI in %0d %s",
                             env.mem.n_rd_bytes - b0, t1 - t0,
                             $sformatf("core cycles = %0.2f bytes/cycle (target >= %0.1f)", fig,
                                       TARGET)));
    if (fig < TARGET)
      idn_env_log::err("acc", $sformatf(
                       "program throughput %0.2f bytes/cycle below %0.1f", fig, TARGET));
  endtask
endclass

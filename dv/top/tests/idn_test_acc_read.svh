// idn_test_acc_read: acceptance measurement 1 of the test plan. Datacenter, t = 40:
// two-plane 16 KiB reads, PAGES sequential pages on each of the 32 dies (back-to-back reads
// of a die, which the scheduler turns into cache reads), die tR 4,000 cycles, 20 random
// bit errors per sector, fixed 100-core-cycle AXI latency. The pages are programmed first
// (with a short tPROG). Figure: corrected bytes written to host memory divided by the core
// cycles from the first doorbell to the last completion; target at least 26 bytes/cycle.
// Steady window: the bytes of pages 1 .. PAGES-1 over the cycles from the last completion of
// page 0 (every die's cache-read chain running) to the last completion.
class idn_test_acc_read extends idn_test_base;
  localparam int unsigned PAGES = 4;
  localparam real TARGET = 26.0;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.fixed_lat = 1;
    env.cfg.sq_log2   = 7;
    env.set_watchdog(3_000_000);
  endfunction

  task body();
    int unsigned t = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    int unsigned nerr = (t >= 40) ? 20 : t / 2;
    idn_cmd c;
    idn_cmd rd[$];
    longint t0, t1, tp0;
    longint bytes = 0;
    longint bytes_st = 0;
    real fig, fig_st;
    fast_nand(4000, 1500, 4000);
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_PROGRAM, d, 2'b11, 40, pg, '0, t);
        env.fw.submit(c, d % 4);
      end
    env.fw.wait_idle(3_000_000);
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++)
        for (int b = 0; b < 32; b++)
          if (full_mask(2'b11) [b])
            env.refm.inject_errors(d, b / IDN_SPP_MAX, 40, pg, b % IDN_SPP_MAX, nerr, t);
    // Reads: all descriptors first, then one doorbell per ring.
    for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++) begin
        c = mk(IDN_OPC_READ, d, 2'b11, 40, pg, '0, t);
        env.fw.submit(c, d % 4, -1, 0);
        rd.push_back(c);
        bytes += c.need_bytes();
      end
    t0 = env.evif.ccyc;
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    env.fw.wait_idle(3_000_000);
    t1  = 0;
    tp0 = 0;
    foreach (rd[i]) begin
      if (rd[i].cpl_cyc > t1) t1 = rd[i].cpl_cyc;
      if (i < NUM_DIES && rd[i].cpl_cyc > tp0) tp0 = rd[i].cpl_cyc;
      if (i >= NUM_DIES) bytes_st += rd[i].need_bytes();
    end
    fig    = real'(bytes) / real'(t1 - t0);
    fig_st = real'(bytes_st) / real'(t1 - tp0);
    $display("%s", $sformatf("IDN-MEASURE acc_read_bw: %0d bytes in %0d core cycles = %0.2f %s",
                             bytes, t1 - t0, fig, $sformatf("bytes/cycle (target >= %0.1f)",
                                                            TARGET)));
    $display("%s", $sformatf("IDN-MEASURE acc_read_bw steady: pages 1..%0d, %0d bytes in %0d %s",
                             PAGES - 1, bytes_st, t1 - tp0,
                             $sformatf("core cycles = %0.2f bytes/cycle", fig_st)));
    if (fig < TARGET)
      idn_env_log::err("acc", $sformatf("read throughput %0.2f bytes/cycle below %0.1f", fig, TARGET
                       ));
  endtask
endclass

// idn_test_acc_dq: acceptance measurement 2 of the test plan. Datacenter: random 4 KiB reads
// (four sectors at a random page and plane), one outstanding per die and resubmitted as it
// completes, die tR 4,000 cycles. After a warm-up, DQ_BUSY is cleared and read after a
// 20,000-core-cycle window; the PHY models count the same window independently. Target:
// at least 80% for every channel. The pages read are erased ones (the bus carries the same
// bytes; the erased path skips the decoder, which this figure does not measure).
class idn_test_acc_dq extends idn_test_base;
  localparam longint WINDOW = 20000;
  localparam real TARGET = 0.80;
  bit stop = 0;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.sq_log2 = 7;
    env.set_watchdog(1_500_000);
  endfunction

  task die_loop(int unsigned d);
    idn_cmd c;
    int unsigned spp4 = (4096 / S < SPP) ? 4096 / S : SPP;
    while (!stop) begin
      int unsigned p = CFG.PLANES > 1 ? $urandom_range(1, 0) : 0;
      int unsigned first = $urandom_range(SPP - spp4, 0);
      logic [31:0] m = ((32'(1) << spp4) - 1) << (first + IDN_SPP_MAX * p);
      c = mk(
          IDN_OPC_READ,
          d,
          2'(1 << p),
          50 + $urandom_range(
              7, 0
          ),
          $urandom_range(
              200, 0
          ),
          m,
          CFG.T_MAX
      );
      env.fw.submit(c, d % 4);
      wait_done(c);
    end
  endtask

  task body();
    logic [31:0] v[NUM_CH];
    longint busy0[NUM_CH];
    real worst = 1.0;
    fast_nand(4000, 2000, 4000);
    for (int d = 0; d < NUM_DIES; d++) begin
      automatic int unsigned dd = d;
      fork
        die_loop(dd);
      join_none
    end
    env.wait_core(30000);
    env.regs.write(idn_reg_model::DQ_BUSY, 0);
    foreach (env.phy[ch]) busy0[ch] = env.phy[ch].n_busy;
    env.wait_core(WINDOW);
    foreach (env.phy[ch]) busy0[ch] = env.phy[ch].n_busy - busy0[ch];
    for (int ch = 0; ch < NUM_CH; ch++) env.regs.read(idn_reg_model::DQ_BUSY + 16'(4 * ch), v[ch]);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      real f = real'(v[ch]) / real'(WINDOW);
      $display("IDN-MEASURE acc_dq_busy ch%0d: DQ_BUSY %0d of %0d cycles = %0.1f%% (PHY model %0d)",
               ch, v[ch], WINDOW, 100.0 * f, busy0[ch]);
      if (f < worst) worst = f;
    end
    $display("IDN-MEASURE acc_dq_busy: worst channel %0.1f%% (target >= %0.0f%%)", 100.0 * worst,
             100.0 * TARGET);
    if (worst < TARGET)
      idn_env_log::err("acc", $sformatf(
                       "DQ busy %0.1f%% below %0.0f%%", 100.0 * worst, 100.0 * TARGET));
    stop = 1;
  endtask
endclass

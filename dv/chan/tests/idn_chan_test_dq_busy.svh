// chan_dq_busy: random 4 KiB reads (4096 data bytes of sectors, t = 40 or T_MAX if smaller),
// one stream per die, with die tR = 4,000 cycles and no back-pressure. Back-to-back reads of
// a die are marked as cache reads where the buffer holds two of them (datacenter). Over
// 20,000 cycles after the first data, the PHY model counts the cycles with a we or re beat;
// the requirement (at the top level) is at least 80% busy, checked here in the datacenter
// configuration and reported in the boot one. The channel's dq_busy_o count is reported.
class idn_chan_test_dq_busy extends idn_chan_test;
  localparam int unsigned WINDOW = 20000;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  virtual task body();
    int unsigned t = CFG.T_MAX < 40 ? CFG.T_MAX : 40;
    int unsigned nsec = 4096 / CFG.SECTOR_BYTES;
    int unsigned nrd = 12;
    bit use_cache = (CFG.BUF_SECTORS >= 2 * ND * nsec);
    real frac, frac_rtl;
    fast_dies(4000, 12000, 20000);
    foreach (env.phy.die[d]) env.phy.die[d].t_rcbsy = 20;
    apply();
    env.max_out = use_cache ? 2 : 1;
    for (int d = 0; d < ND; d++)
      for (int p = 0; p < 2; p++) for (int pg = 0; pg < nrd; pg++) fill_page(d, 60, p, pg);
    for (int n = 0; n < nrd; n++) begin
      for (int d = 0; d < ND; d++) begin
        idn_chan_op_rec r;
        idn_smask_t m = '0;
        logic [1:0] pm;
        if (nsec <= SPP) begin
          int unsigned pl = $urandom_range(1);
          int unsigned first = $urandom_range(SPP / nsec - 1) * nsec;
          for (int i = 0; i < nsec; i++) m[IDN_SPP_MAX*pl+first+i] = 1'b1;
          pm = 2'b01 << pl;
        end else begin
          m  = smask_of(2'b11, 1'b0);
          pm = 2'b11;
        end
        r = mk_read(d, pm, 60, n, m, t);
        r.op.cache = use_cache && (n + 1 < nrd);
        env.issue(r);
      end
    end
    // Start the window at the first data-out byte.
    while (env.phy.n_data_busy == 0) @(negedge env.vif.clk);
    env.phy.clear_stats();
    env.n_dqb  = 0;
    env.n_meas = 0;
    env.meas   = 1;
    repeat (WINDOW) @(negedge env.vif.clk);
    env.meas = 0;
    frac = real'(env.phy.n_busy) / real'(env.phy.n_cyc);
    frac_rtl = real'(env.n_dqb) / real'(env.n_meas);
    $display("IDN-MEASURE chan_dq_busy %0d cycles: DQ busy %0.3f (PHY model) %0.3f (dq_busy_o) %s",
             env.phy.n_cyc, frac, frac_rtl,
             $sformatf("data %0.3f cache reads %0d",
                       real'(env.phy.n_data_busy) / real'(env.phy.n_cyc), use_cache));
    if (CFG.NUM_CH == 8 && frac < 0.80)
      env.err($sformatf("DQ busy %0.3f below 0.80 over %0d cycles", frac, WINDOW));
    env.wait_idle();
  endtask
endclass

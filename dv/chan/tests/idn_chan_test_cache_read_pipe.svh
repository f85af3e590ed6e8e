// chan_cache_read_pipe: cache read chains of six full pages on one die, first on one plane,
// then on two planes (t = 40, or T_MAX if smaller), every read but the last of a chain
// with the cache flag (random cache read 31h, the last page 3Fh), and tR set to 5/4 of a
// two-plane page's data output at PHY_BEATS bytes per cycle in the datacenter configuration
// and to twice it in the boot one (a 2 KiB page's data is short against the fixed cache
// read command and column change time of a page). The data output of a page must
// overlap the array read of the next: in steady state (DATA_DONE of page 1 to DATA_DONE of
// page 5, four pages) the time per page must be at most 1.10 x max(data output, tR), where
// data output is the PHY model's count of data-out cycles per page. Data output, tR, their
// sum and the time per page are reported. Slot contents and decode jobs are checked as in
// every read.
class idn_chan_test_cache_read_pipe extends idn_chan_test;
  localparam int unsigned CHAIN = 6;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  task run_chain(logic [1:0] pm, int unsigned t, int unsigned t_r, int unsigned blk);
    idn_chan_op_rec w[$];
    real dout, per, lim;
    for (int n = 0; n < CHAIN; n++) for (int p = 0; p < 2; p++) fill_page(0, blk, p, n);
    env.phy.clear_stats();
    for (int n = 0; n < CHAIN; n++) begin
      idn_chan_op_rec r = mk_read(0, pm, blk, n, smask_of(pm, 1'b0), t);
      r.op.cache = (n + 1 < CHAIN);
      w.push_back(r);
      env.issue(r);
    end
    env.wait_idle();
    dout = real'(env.phy.n_data_busy) / real'(CHAIN);
    per  = real'(w[CHAIN-1].t_dd - w[1].t_dd) / real'(CHAIN - 2);
    lim  = 1.10 * ((dout > real'(t_r)) ? dout : real'(t_r));
    $display("IDN-MEASURE chan_cache_read_pipe planes %b: data output %0.0f cycles per page, %s",
             pm, dout, $sformatf("tR %0d, sum %0.0f, time per page %0.1f cycles (limit %0.0f)",
                                 t_r, dout + real'(t_r), per, lim));
    if (per > lim)
      env.err($sformatf("planes %b: %0.1f cycles per page, more than %0.0f", pm, per, lim));
  endtask

  virtual task body();
    int unsigned t = CFG.T_MAX < 40 ? CFG.T_MAX : 40;
    int unsigned dout2 = 2 * SPP * idn_area_bytes(CFG, t) / CFG.PHY_BEATS;
    int unsigned t_r = (CFG.NUM_CH == 8) ? dout2 * 5 / 4 : dout2 * 2;
    fast_dies(t_r, 4000, 3000);
    apply();
    env.max_out = 2;
    run_chain(2'b01, t, t_r, 92);
    run_chain(2'b11, t, t_r, 93);
  endtask
endclass

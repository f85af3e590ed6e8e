// chan_cache_prog_pipe: cache program chains of six full pages on one die, first on one
// plane, then on two planes (t = 40, or T_MAX if smaller), every program but the last of a
// chain with the cache flag, and tPROG set to 5/4 of a two-plane page's data input at
// PHY_BEATS bytes per cycle in the datacenter configuration and to twice it in the boot
// one (a 2 KiB page's data is short against the fixed command, status and T_ADL time of a
// page). The next page's data input must overlap the previous page's
// array time: in steady state (DATA_DONE of page 1 to DATA_DONE of page 5, four pages) the
// time per page must be at most 1.10 x max(data input, tPROG), where data input is the
// PHY model's count of data-in cycles per page. Data input, tPROG, their sum and the time
// per page are reported. Data, events, fail planes and frees are checked as in every
// program (a program's OP_DONE only once its page is in the die model's array).
class idn_chan_test_cache_prog_pipe extends idn_chan_test;
  localparam int unsigned CHAIN = 6;

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  task run_chain(logic [1:0] pm, int unsigned t, int unsigned t_prog, int unsigned blk);
    idn_chan_op_rec w[$];
    real din, per, lim;
    env.phy.clear_stats();
    for (int n = 0; n < CHAIN; n++) begin
      idn_chan_op_rec r = mk_prog(0, pm, blk, n, smask_of(pm, 1'b0), t);
      r.op.cache = (n + 1 < CHAIN);
      w.push_back(r);
      env.issue(r);
    end
    env.wait_idle();
    din = real'(env.phy.n_data_busy) / real'(CHAIN);
    per = real'(w[CHAIN-1].t_dd - w[1].t_dd) / real'(CHAIN - 2);
    lim = 1.10 * ((din > real'(t_prog)) ? din : real'(t_prog));
    $display("IDN-MEASURE chan_cache_prog_pipe planes %b: data input %0.0f cycles per page, %s",
             pm, din, $sformatf("tPROG %0d, sum %0.0f, time per page %0.1f cycles (limit %0.0f)",
                                t_prog, din + real'(t_prog), per, lim));
    if (per > lim)
      env.err($sformatf("planes %b: %0.1f cycles per page, more than %0.0f", pm, per, lim));
  endtask

  virtual task body();
    int unsigned t = CFG.T_MAX < 40 ? CFG.T_MAX : 40;
    int unsigned din2 = 2 * SPP * idn_area_bytes(CFG, t) / CFG.PHY_BEATS;
    int unsigned t_prog = (CFG.NUM_CH == 8) ? din2 * 5 / 4 : din2 * 2;
    fast_dies(4000, t_prog, 3000);
    apply();
    env.max_out = 2;
    run_chain(2'b01, t, t_prog, 90);
    run_chain(2'b11, t, t_prog, 91);
  endtask
endclass

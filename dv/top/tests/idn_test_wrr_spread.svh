// idn_test_wrr_spread: weighted round-robin shares of the dispatch unit with the rings'
// commands spread over all dies (front-end chapter, dispatch and validation: SQ_WEIGHT
// descriptors per turn among rings with a landed descriptor and no unresolved wait; a turn
// counts descriptors consumed). Weights 8, 4, 2, 1. The test runs NB batches; in each, the
// firmware writes C_r single-sector reads into ring r (dies taken in turn over all dies of
// all channels, so no die gets more than DIE_Q_DEPTH of a batch and no descriptor waits for
// a die credit) and then rings the four doorbells, so every ring holds descriptors while the
// dispatch unit drains them at its own rate (the NAND side is far slower than dispatch and
// does not throttle it until a die queue is full, which the per-die count rules out).
// Window of a batch: its dispatches WARM+1 .. WARM+N (N = 5 W, W = 15), after the warm-up in
// which the rings' first fetches land one after another. At every dispatch in the window
// every ring must have a fetched descriptor not yet dispatched (scoreboard fetch count minus
// dispatches, AR side: a landed descriptor is not visible from outside). Bound: with every
// ring eligible the arbiter repeats w_r dispatches of ring r in ring order, a period of W;
// a window of N consecutive dispatches holds N / W whole periods and a circular run of
// N mod W, so |d_r - N w_r / W| <= w_r per batch (and NB w_r over all batches, whose shares
// are reported per 1,000 against the weight shares).
class idn_test_wrr_spread extends idn_test_base;
  localparam int unsigned NB = 8;
  localparam int unsigned WARM = 16;
  localparam int unsigned SLACK = 6;
  int unsigned w[4] = '{8, 4, 2, 1};
  int unsigned wsum = 15;
  int unsigned n_win;
  int unsigned cnt[4];  // descriptors per ring per batch
  int unsigned ring_of[int];
  int unsigned disp[4];  // dispatched since the start
  int unsigned n_disp;  // dispatches of the current batch
  int unsigned win_d[4];  // dispatches in the current batch's window
  int unsigned tot_d[4];
  int unsigned starved;
  string seq;
  bit stop_mon;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    foreach (w[r]) env.cfg.weight[r] = w[r];
    env.cfg.lat_min = 2;
    env.cfg.lat_max = 8;
    env.set_watchdog(8_000_000);
  endfunction

  task monitor();
    while (!stop_mon) begin
      @(negedge env.evif.clk_core);
      foreach (idn_unit_probe::chev[k]) begin
        idn_unit_probe::chev_t v = idn_unit_probe::chev[k];
        int unsigned r;
        bit in_win;
        if (v.what != 2) continue;
        if (!ring_of.exists(v.tag0)) begin
          idn_env_log::err("test", $sformatf("dispatch of tag %0d, not submitted", v.tag0));
          continue;
        end
        r = ring_of[v.tag0];
        ring_of.delete(v.tag0);
        n_disp++;
        in_win = n_disp > WARM && n_disp <= WARM + n_win;
        if (in_win) begin
          for (int q = 0; q < 4; q++) if (q != r && env.sb.fetch_desc[q] <= disp[q]) starved++;
          win_d[r]++;
          if (seq.len() < 2 * wsum) seq = {seq, $sformatf("%0d", r)};
        end
        disp[r]++;
      end
      idn_unit_probe::chev.delete();
    end
  endtask

  task body();
    int unsigned g = 0;
    int unsigned need = 0;
    n_win = 5 * wsum;
    // Per ring: its window share, its share of the warm-up at most, and slack.
    foreach (w[r]) begin
      cnt[r] = n_win * w[r] / wsum + WARM + SLACK;
      need += cnt[r];
    end
    if (need > CFG.NUM_TAGS || (need + NUM_DIES - 1) / NUM_DIES > CFG.DIE_Q_DEPTH ||
        cnt[0] >= (1 << env.cfg.sq_log2)) begin
      idn_env_log::err("test", $sformatf(
                       "a batch of %0d descriptors does not fit the tags, die queues or rings", need
                       ));
      return;
    end
    fast_nand();
    idn_unit_probe::chev.delete();
    fork
      monitor();
    join_none
    for (int b = 0; b < NB; b++) begin
      n_disp = 0;
      win_d = '{0, 0, 0, 0};
      seq = "";
      for (int r = 0; r < 4; r++)
      for (int k = 0; k < cnt[r]; k++) begin
        int unsigned d = g % NUM_DIES;
        int unsigned s = (g / NUM_DIES) % SPP;
        idn_cmd c = mk(IDN_OPC_READ, d, 2'b01, 30 + b % 4, b, 32'(1) << s, CFG.T_MIN);
        g++;
        env.fw.submit(c, r, -1, 0);
        ring_of[c.tag] = r;
      end
      for (int r = 0; r < 4; r++) env.fw.doorbell(r);
      env.fw.wait_idle(2_000_000);
      env.wait_core(20);
      idn_env_log::info("test", $sformatf(
                        "batch %0d: window dispatches per ring %0d %0d %0d %0d, first rings %s",
                        b,
                        win_d[0],
                        win_d[1],
                        win_d[2],
                        win_d[3],
                        seq
                        ));
      for (int r = 0; r < 4; r++) begin
        real e = real'(n_win) * w[r] / wsum;
        tot_d[r] += win_d[r];
        if ((win_d[r] > e ? win_d[r] - e : e - win_d[r]) > w[r])
          idn_env_log::err("test", $sformatf(
                           "batch %0d ring %0d: %0d dispatched in the window, %.1f +- %0d expected",
                           b,
                           r,
                           win_d[r],
                           e,
                           w[r]
                           ));
      end
    end
    stop_mon = 1;
    if (starved != 0)
      idn_env_log::err(
          "test", $sformatf(
          "%0d times a ring had no fetched descriptor at a dispatch in a window", starved));
    for (int r = 0; r < 4; r++) begin
      real e = real'(NB * n_win) * w[r] / wsum;
      idn_env_log::info("test", $sformatf(
                        "ring %0d weight %0d: %0d of %0d window dispatches (%.1f per 1000, %s",
                        r,
                        w[r],
                        tot_d[r],
                        NB * n_win,
                        1000.0 * tot_d[r] / (NB * n_win),
                        $sformatf(
                            "weight share %.1f), %.1f +- %0d expected",
                            1000.0 * w[r] / wsum,
                            e,
                            NB * w[r]
                        )
                        ));
      if ((tot_d[r] > e ? tot_d[r] - e : e - tot_d[r]) > NB * w[r])
        idn_env_log::err("test", $sformatf(
                         "ring %0d: %0d dispatched over all windows, %.1f +- %0d expected",
                         r,
                         tot_d[r],
                         e,
                         NB * w[r]
                         ));
    end
  endtask
endclass

// idn_test_wrr: weighted round-robin over the four submission rings, measured over a long
// window. Weights 8, 4, 2, 1 (SQ_WEIGHT, register chapter). Every command is an erase of die
// 0, so the rings' head descriptors all wait for the same die credit (front-end chapter,
// action 4): each credit returned is one dispatch, chosen by the dispatch arbiter among all
// four rings. The firmware keeps every ring non-empty: whenever a tag is free it submits to
// the ring with the fewest descriptors not yet dispatched; an erase (tBERS T_BERS cycles) is
// long against the firmware's refill (completion, reap, submit, fetch), so the ring that
// was just served has its next descriptor before the next credit comes back (+t_bers=<n>
// sets it; the datacenter form, whose tags let every ring hold CAP descriptors, runs a
// shorter erase).
// Dispatches are the commands the scheduler accepts (unit probe); fetches are the
// descriptors the block reads from each ring (scoreboard). The window is N_WIN dispatches
// after WARM; at every dispatch in it every ring must have a fetched descriptor not yet
// dispatched. Bounds (W = 15, N = N_WIN):
// * dispatch: the arbiter gives ring r w_r dispatches per turn, turns in ring order, so the
//   sequence repeats every W dispatches; a window of N = K W + m (m < W) holds K whole
//   periods and a circular run of m, in which ring r has between 0 and w_r dispatches:
//   |d_r - N w_r / W| <= w_r;
// * fetch: a ring fetches only into free prefetch space and its buffer drains only through
//   dispatch, so fetched minus dispatched descriptors of a ring (landed and in flight) stays
//   within 0 .. PREFETCH; whole bursts of up to PREFETCH are counted when requested:
//   |f_r - d_r| <= PREFETCH, so |f_r - N w_r / W| <= w_r + PREFETCH.
class idn_test_wrr extends idn_test_base;
  localparam int unsigned WARM = 30;
  localparam int unsigned N_WIN = 360;
  localparam int unsigned CAP = 12;  // descriptors not yet dispatched per ring, at most
  int unsigned w[4] = '{8, 4, 2, 1};
  int unsigned t_bers = 1200;
  int unsigned ring_of[int];  // tag -> ring of its latest submission
  int unsigned pend[4];  // submitted, not yet dispatched
  int unsigned disp[4];  // dispatched since the start
  int unsigned n_disp;
  int unsigned starved;  // dispatches in the window with a ring holding no fetched descriptor
  int unsigned d0[4], f0[4], d1[4], f1[4];
  bit in_win, done_win, stop_mon;
  string seq;  // rings of the window's first 48 dispatches, for diagnosis

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    if ($value$plusargs("t_bers=%d", t_bers));
    foreach (w[r]) env.cfg.weight[r] = w[r];
    env.set_watchdog(4_000_000);
  endfunction

  // Commands accepted by the scheduler, one per cycle at most.
  task monitor();
    while (!stop_mon) begin
      @(negedge env.evif.clk_core);
      foreach (idn_unit_probe::chev[k]) begin
        idn_unit_probe::chev_t v = idn_unit_probe::chev[k];
        int unsigned r;
        if (v.what != 2) continue;
        if (!ring_of.exists(v.tag0)) begin
          idn_env_log::err("test", $sformatf("dispatch of tag %0d, not submitted", v.tag0));
          continue;
        end
        r = ring_of[v.tag0];
        if (in_win)
          for (int q = 0; q < 4; q++) if (q != r && env.sb.fetch_desc[q] <= disp[q]) starved++;
        if (in_win && n_disp < WARM + 48) seq = {seq, $sformatf("%0d", r)};
        pend[r]--;
        disp[r]++;
        n_disp++;
        if (n_disp == WARM) begin
          d0 = disp;
          f0 = env.sb.fetch_desc;
          in_win = 1;
        end else if (n_disp == WARM + N_WIN) begin
          d1 = disp;
          f1 = env.sb.fetch_desc;
          in_win = 0;
          done_win = 1;
        end
      end
      idn_unit_probe::chev.delete();
    end
  endtask

  task feed();
    int unsigned k = 0;
    while (!done_win) begin
      int unsigned r = 0;
      idn_cmd c;
      for (int q = 1; q < 4; q++) if (pend[q] < pend[r]) r = q;
      if (env.fw.tag_free.size() == 0 || pend[r] >= CAP) begin
        @(negedge env.evif.clk_host);
        continue;
      end
      c = mk(IDN_OPC_ERASE, 0, 2'b01, 10 + k % 200, 0);
      k++;
      env.fw.submit(c, r, -1, 0);
      ring_of[c.tag] = r;
      pend[r]++;
      env.fw.doorbell(r);
    end
  endtask

  task body();
    int unsigned wsum = 0;
    real n, lim_d, lim_f, ed, ef;
    foreach (w[r]) wsum += w[r];
    fast_nand(800, 2000, t_bers);
    idn_unit_probe::chev.delete();
    fork
      monitor();
    join_none
    feed();
    env.fw.wait_idle(2_000_000);
    stop_mon = 1;
    n = N_WIN;
    idn_env_log::info(
        "test", $sformatf(
        "window of %0d dispatches, %0d with a ring empty; first rings %s", N_WIN, starved, seq));
    if (starved != 0)
      idn_env_log::err(
          "test", $sformatf(
          "%0d times a ring had no fetched descriptor at a dispatch in the window", starved));
    for (int r = 0; r < 4; r++) begin
      int unsigned dr = d1[r] - d0[r];
      int unsigned fr = f1[r] - f0[r];
      ed = n * w[r] / wsum;
      lim_d = w[r];
      lim_f = w[r] + CFG.PREFETCH;
      idn_env_log::info(
          "test", $sformatf(
          "ring %0d weight %0d: %0d dispatched, %0d fetched, %.1f expected", r, w[r], dr, fr, ed));
      if ((dr > ed ? dr - ed : ed - dr) > lim_d)
        idn_env_log::err(
            "test", $sformatf(
            "ring %0d: %0d dispatched in the window, %.1f +- %.0f expected", r, dr, ed, lim_d));
      ef = fr;
      if ((ef > ed ? ef - ed : ed - ef) > lim_f)
        idn_env_log::err(
            "test", $sformatf(
            "ring %0d: %0d fetched in the window, %.1f +- %.0f expected", r, fr, ed, lim_f));
    end
  endtask
endclass

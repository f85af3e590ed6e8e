// idn_test_poll_lat: status poll latency under a mixed load. Every die runs its own stream
// of commands (program of a fresh two-plane page, read back of a page it wrote, erase of
// another block, in a random mix; t = T_MAX), all dies at once, so that on each channel
// busy periods of programs and erases end while other dies output read data. The
// scoreboard checks every read. From each channel's PHY model poll latency records, for
// every busy period of a program or erase that ends during another die's data output
// (ready: R/B# high, or the die's first check when R/B# rose before it), the requirement
// "below one sector's output time plus POLL_INT" is checked in two parts, since at the top
// level a sector's output takes longer than ceil(A / PHY_BEATS) cycles whenever the
// receive path waits for the buffer (data-out waits for credits): (i) the poll comes at
// the first sector boundary after ready (no more data output before it than the rest of
// that sector), and (ii) within POLL_INT of that boundary (the last data-out beat before
// it). Exception to (i): each status poll of a third die between R/B# and the poll may
// take one boundary first (one job per boundary, polls first, as the sequencer chapter
// states); such polls are counted. The R/B#-to-poll time is printed, worst per channel,
// with the number of polls not below one sector at the full rate plus POLL_INT.
class idn_test_poll_lat extends idn_test_base;
  // Boot pages are short against the busy times: more operations for as many busy ends
  // during data outputs.
  int unsigned n_iter = (NUM_DIES > 8) ? 16 : 48;
  int unsigned n_loops_done = 0;

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.sq_log2 = 7;
    env.set_watchdog(6_000_000);
  endfunction

  task die_loop(int unsigned d);
    int unsigned pg = 0;
    idn_cmd w[$];
    for (int unsigned i = 0; i < n_iter; i++) begin
      idn_cmd c;
      int unsigned k = $urandom_range(99);
      if (w.size() == 0 || k < 35) begin
        logic [1:0] pm = (CFG.PLANES > 1) ? 2'b11 : 2'b01;
        c = mk(IDN_OPC_PROGRAM, d, pm, 20, pg++, '0, CFG.T_MAX);
        w.push_back(c);
      end else if (k < 85) begin
        idn_cmd p = w[$urandom_range(w.size()-1)];
        c = mk(IDN_OPC_READ, d, 2'(p.plane_mask), 20, p.page, '0, CFG.T_MAX);
      end else begin
        c = mk(IDN_OPC_ERASE, d, 2'b01, 21 + $urandom_range(3), 0);
      end
      env.fw.submit(c, d % 4);
      wait_done(c);
    end
    n_loops_done++;
  endtask

  // First check delay of the busy phase after its command (programmed timings).
  function longint first_delay(idn_pkg::idn_ctl_t t, logic [7:0] c);
    longint v = t.tim[IDN_TIM_POLL_I];
    if (c == t.opt[IDN_OPT_PROG_2].code || c == t.opt[IDN_OPT_PROG_2PLANE].code)
      v = t.tim[IDN_TIM_POLL_P];
    else if (c == t.opt[IDN_OPT_ERASE_2].code) v = t.tim[IDN_TIM_POLL_E];
    else if (c == t.opt[IDN_OPT_RESET].code) v = t.tim[IDN_TIM_RST];
    else if (c == t.opt[IDN_OPT_SET_FEAT].code) v = t.tim[IDN_TIM_FEAT];
    if (v < longint'(t.tim[IDN_TIM_WB]) + 4) v = longint'(t.tim[IDN_TIM_WB]) + 4;
    return v;
  endfunction

  task body();
    int unsigned a_bytes = idn_area_bytes(CFG, CFG.T_MAX);
    int unsigned sec_cyc = (a_bytes + CFG.PHY_BEATS - 1) / CFG.PHY_BEATS;
    longint worst_all = 0;
    int unsigned n_all = 0, n_nom_all = 0;
    fast_nand(1500, 3000, 4000);
    for (int d = 0; d < NUM_DIES; d++) begin
      automatic int unsigned dd = d;
      fork
        die_loop(dd);
      join_none
    end
    wait (n_loops_done == NUM_DIES);
    env.fw.wait_idle();
    foreach (env.phy[ch]) begin
      idn_pkg::idn_ctl_t t = env.phy[ch].ctl;
      longint nominal = longint'(sec_cyc) + longint'(t.tim[IDN_TIM_POLL_I]);
      longint worst = 0;
      int unsigned n = 0, n_nom = 0, n_del = 0;
      foreach (env.phy[ch].plat[i]) begin
        longint ready, lat, off, next_b, tail;
        int unsigned n_other;
        if (!env.phy[ch].plat[i].polled || !env.phy[ch].plat[i].during ||
            env.phy[ch].plat[i].conf == t.opt[IDN_OPT_CACHE_PROG].code)
          continue;
        ready = env.phy[ch].plat[i].rise - env.phy[ch].plat[i].busy +
            first_delay(t, env.phy[ch].plat[i].conf);
        if (ready < env.phy[ch].plat[i].rise) ready = env.phy[ch].plat[i].rise;
        lat = env.phy[ch].plat[i].poll - ready;
        n++;
        if (lat > worst) worst = lat;
        if (lat >= nominal) begin
          // Data-out rate while the poll waited: below PHY_BEATS bytes per cycle when the
          // receive path waited for credits.
          n_nom++;
          $display(
              "IDN-INFO poll_lat ch%0d die %0d: %0d cycles, %0d data bytes in %0d cycles before it",
              ch, env.phy[ch].plat[i].die, lat,
              env.phy[ch].plat[i].nb_poll - env.phy[ch].plat[i].nb_rise,
              env.phy[ch].plat[i].last_pd - ready);
        end
        // (i) At the first sector boundary after R/B# (sector areas counted from the start
        // of the output; within the R/B# latency of a boundary, the one after it).
        if (ready == env.phy[ch].plat[i].rise) begin
          off = env.phy[ch].plat[i].nb_rise - env.phy[ch].plat[i].nb_x0;
          next_b = env.phy[ch].plat[i].nb_x0 + (off / a_bytes + 1) * a_bytes;
          if (next_b - env.phy[ch].plat[i].nb_rise <= longint'(8 * CFG.PHY_BEATS))
            next_b += a_bytes;
          // A status poll of a third die may take a boundary first (polls first, one job
          // per boundary): one more sector per such poll, counted as delayed.
          n_other = env.phy[ch].plat[i].st_poll - env.phy[ch].plat[i].st_rise;
          if (n_other != 0) n_del++;
          next_b += longint'(n_other) * a_bytes;
          if (env.phy[ch].plat[i].nb_poll > next_b)
            idn_env_log::err("poll_lat", $sformatf(
                             "ch%0d die %0d (%02Xh, R/B# %0d): poll after %0d bytes, boundary %0d",
                             ch,
                             env.phy[ch].plat[i].die,
                             env.phy[ch].plat[i].conf,
                             env.phy[ch].plat[i].rise,
                             env.phy[ch].plat[i].nb_poll - env.phy[ch].plat[i].nb_rise,
                             next_b - env.phy[ch].plat[i].nb_rise
                             ));
        end
        // (ii) From that boundary (the last data-out beat before the poll) within POLL_INT.
        tail = env.phy[ch].plat[i].poll - ((env.phy[ch].plat[i].last_pd > ready) ?
            env.phy[ch].plat[i].last_pd : ready);
        if (tail >= longint'(t.tim[IDN_TIM_POLL_I]))
          idn_env_log::err("poll_lat", $sformatf(
                           "ch%0d die %0d (%02Xh, R/B# %0d): poll %0d after the data, POLL_INT %0d",
                           ch,
                           env.phy[ch].plat[i].die,
                           env.phy[ch].plat[i].conf,
                           env.phy[ch].plat[i].rise,
                           tail,
                           t.tim[IDN_TIM_POLL_I]
                           ));
      end
      $display(
          "IDN-MEASURE poll_lat ch%0d: %0d polls, R/B# to poll worst %0d cycles, %0d not below %0d",
          ch, n, worst, n_nom, nominal);
      $display("IDN-INFO poll_lat ch%0d: %0d polls after a third die's poll at a boundary", ch,
               n_del);
      if (worst > worst_all) worst_all = worst;
      n_all += n;
      n_nom_all += n_nom;
    end
    $display(
        "IDN-MEASURE poll_lat: %0d polls, R/B# to poll worst %0d, %0d not below %0d + POLL_INT",
        n_all, worst_all, n_nom_all, sec_cyc);
    if (n_all == 0) idn_env_log::err("poll_lat", "no busy period ended during a data output");
  endtask
endclass

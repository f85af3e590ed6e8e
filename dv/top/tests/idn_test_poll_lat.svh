// idn_test_poll_lat: status poll latency under a mixed load. Every die runs its own stream
// of commands (program of a fresh two-plane page, read back of a page it wrote, erase of
// another block, in a random mix; t = T_MAX), all dies at once, so that on each channel
// busy periods of programs and erases end while other dies output read data. The
// scoreboard checks every read. From each channel's PHY model poll latency records, for
// every busy period of a program or erase that ends during another die's data output
// (ready: R/B# high, or the die's first check when R/B# rose before it), the requirement
// "below one sector's output time plus POLL_INT" is checked for every poll in this form:
// R/B#-to-poll time below the output time of the sector in progress when the sequencer
// sees the die ready (R/B# plus its synchronizer latency, four cycles; the next sector
// when that falls between two), plus POLL_INT, plus that latency. The sector's output
// time is the one the PHY model measured on the bus, from its first to its last data-out
// beat: at the top level a sector takes longer than ceil(A / PHY_BEATS) cycles whenever
// the receive path waits for the buffer (data-out waits for credits), and a poll cannot
// be inserted before the sector's end. The R/B#-to-poll time is printed, worst per
// channel, with the number of polls above that bound and above the nominal one (a sector
// at the full rate, ceil(A / PHY_BEATS) cycles, plus POLL_INT plus the latency).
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

  task body();
    int unsigned a_bytes = idn_area_bytes(CFG, CFG.T_MAX);
    int unsigned sec_cyc = (a_bytes + CFG.PHY_BEATS - 1) / CFG.PHY_BEATS;
    // R/B# synchronizer latency of the sequencer chapter (cycles from the pin to the die
    // context).
    longint rb_sync = 4;
    longint worst_all = 0;
    int unsigned n_all = 0, n_nom_all = 0, n_over_all = 0;
    foreach (env.phy[ch]) env.phy[ch].sect_bytes = a_bytes;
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
      longint nominal = longint'(sec_cyc) + longint'(t.tim[IDN_TIM_POLL_I]) + rb_sync;
      longint worst = 0, worst_sect = 0;
      int unsigned n = 0, n_nom = 0, n_over = 0;
      foreach (env.phy[ch].plat[i]) begin
        longint sc_first, sc_last;
        longint ready, lat, t_sect, bound;
        longint rise = env.phy[ch].plat[i].rise;
        longint poll = env.phy[ch].plat[i].poll;
        logic [7:0] conf = env.phy[ch].plat[i].conf;
        int die = env.phy[ch].plat[i].die;
        if (!env.phy[ch].plat[i].polled || !env.phy[ch].plat[i].during ||
            conf == t.opt[IDN_OPT_CACHE_PROG].code)
          continue;
        ready = rise - env.phy[ch].plat[i].busy + idn_nand_ops::first_delay(t, conf);
        if (ready < rise) ready = rise;
        lat = poll - ready;
        // The sector in progress when the die context sees R/B# high (the next one when that
        // falls between two); the nominal time when the poll came before any further sector
        // of that output ended.
        t_sect = longint'(sec_cyc);
        if (env.phy[ch].sect_at(
                env.phy[ch].plat[i].xdie, ready + rb_sync, sc_first, sc_last
            ) && sc_last <= poll)
          t_sect = sc_last - sc_first + 1;
        bound = t_sect + longint'(t.tim[IDN_TIM_POLL_I]) + rb_sync;
        n++;
        if (lat > worst) worst = lat;
        if (t_sect > worst_sect) worst_sect = t_sect;
        if (lat >= nominal) begin
          n_nom++;
          $display("IDN-INFO poll_lat ch%0d die %0d: %0d cycles, sector %0d cycles, bound %0d", ch,
                   die, lat, t_sect, bound);
        end
        if (lat >= bound) begin
          n_over++;
          idn_env_log::err("poll_lat", $sformatf(
                           "ch%0d die %0d (%02Xh, R/B# %0d): poll %0d cycles after, bound %0d",
                           ch,
                           die,
                           conf,
                           rise,
                           lat,
                           bound
                           ));
        end
      end
      $display("IDN-MEASURE poll_lat ch%0d: %0d polls, worst %0d cycles, %0d not below %0d", ch, n,
               worst, n_nom, nominal);
      $display("IDN-MEASURE poll_lat ch%0d: %0d not below the measured bound, longest sector %0d",
               ch, n_over, worst_sect);
      if (worst > worst_all) worst_all = worst;
      n_all += n;
      n_nom_all += n_nom;
      n_over_all += n_over;
    end
    $display(
        "IDN-MEASURE poll_lat: %0d polls, R/B# to poll worst %0d, %0d not below %0d + %0s + %0d",
        n_all, worst_all, n_nom_all, sec_cyc, "POLL_INT", rb_sync);
    $display("IDN-MEASURE poll_lat: %0d not below the measured sector + POLL_INT + %0d",
             n_over_all, rb_sync);
    if (n_all == 0) idn_env_log::err("poll_lat", "no busy period ended during a data output");
  endtask
endclass

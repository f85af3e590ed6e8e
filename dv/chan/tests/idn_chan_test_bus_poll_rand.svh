// chan_bus_poll_rand: random variant of chan_bus_poll on fixed seeds. Random timings, random
// back-pressure on every port, a slow buffer port (the receive FIFO fills and data-out waits for
// credits inside sectors). Rounds: a random die reads a whole two-plane page at a random t; before
// its output the other dies start programs, erases and reads whose busy times end during it; during
// it they get set features, get features and resets at random sector points; in some rounds a tag
// of the outputting read is aborted while its output is paused for an inserted job. Each round
// checks, from the PHY model's records, that every status poll of a busy period that ended during
// the output, and every short start issued during it, came within ND - 1 sector areas of data, and
// that every such poll's R/B#-to-poll time is below the output time of the sector in progress when
// the sequencer saw R/B# high (as the PHY model measured it: waits for credits lengthen a sector)
// plus POLL_INT plus the R/B# synchronizer latency (the requirement). Last: a channel reset while
// the output is paused with an inserted poll: a die's erase hangs and times out while another die,
// whose cache program waits for ARDY, is polled at every boundary; attempts with the timeout moved
// by a fraction of a sector until the TIMEOUT event comes with the poll's CE# low. The reset must
// then complete, the outputting read complete whole, and every die work afterwards. The scoreboard
// checks every operation; the PHY model checks CE# and every timing.
class idn_chan_test_bus_poll_rand extends idn_chan_test_bus_poll;
  idn_chan_op_rec busy_rec[ND];

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  function bit die_free(int unsigned d);
    return busy_rec[d] == null || busy_rec[d].done;
  endfunction

  function void put(idn_chan_op_rec r, bit noted = 0, logic [7:0] code = 8'h00);
    busy_rec[r.op.ldie] = r;
    if (noted) short_op(r, code);
    else env.issue(r);
  endfunction

  task round(int unsigned n);
    int unsigned a = $urandom_range(ND - 1);
    int unsigned t = $urandom_range(CFG.T_MAX, CFG.T_MIN);
    int unsigned nsec = 2 * SPP;
    int unsigned out_cyc;
    idn_chan_op_rec ra;
    longint t0;
    bit do_abort = ($urandom_range(2) == 0);
    sec_bytes = idn_area_bytes(CFG, t);
    sec_cyc = (sec_bytes + NB - 1) / NB;
    env.phy.sect_bytes = sec_bytes;
    out_cyc = nsec * sec_cyc;
    env.phy.plat.delete();
    st_die.delete();
    st_code.delete();
    st_nb.delete();
    st_cyc.delete();
    for (int d = 0; d < ND; d++) begin
      env.phy.die[d].t_r = $urandom_range(out_cyc, 300);
      env.phy.die[d].t_prog = $urandom_range(out_cyc, 400);
      env.phy.die[d].t_bers = $urandom_range(out_cyc, 400);
    end
    env.phy.die[a].t_r = 300;
    // Array operations of the other dies, started before the output.
    for (int d = 0; d < ND; d++) begin
      int unsigned k = $urandom_range(2);
      if (d == a) continue;
      if (k == 0) begin
        idn_smask_t m = '0;
        m[$urandom_range(SPP-1)] = 1'b1;
        put(mk_prog(d, 2'b01, 80 + n, 0, m, t));
      end else if (k == 1) begin
        put(mk(IDN_NOP_ERASE, d, 2'($urandom_range(3, 1)), 90 + n));
      end else begin
        fill_page(d, 100, 0, n);
        put(mk_read(d, 2'b01, 100, n, smask_of(2'b01, 1'b1), t));
      end
    end
    fill_page(a, 110, 0, n);
    fill_page(a, 110, 1, n);
    ra = mk_read(a, 2'b11, 110, n, smask_of(2'b11, 1'b0), t);
    env.phy.die[a].n_dout_data = 0;
    put(ra);
    t0 = env.cyc;
    while (env.phy.die[a].n_dout_data == 0 && env.cyc - t0 < 200000) @(negedge env.vif.clk);
    // Short operations at random sector points of the output.
    for (int j = 0; j < 3; j++) begin
      int unsigned d = $urandom_range(ND - 1);
      int unsigned k = $urandom_range(2);
      t0 = env.cyc;
      while (env.phy.die[a].n_dout_data < (j * nsec / 4 + $urandom_range(
          nsec / 4
      )) * sec_bytes && !ra.done && env.cyc - t0 < 200000)
      @(negedge env.vif.clk);
      if (d == a || !die_free(d) || ra.done) continue;
      if (k == 0) begin
        put(feat(IDN_NOP_SET_FEAT, d, 8'h20 + 8'(d), $urandom), 1, ctl.opt[IDN_OPT_SET_FEAT].code);
      end else if (k == 1) begin
        put(feat(IDN_NOP_GET_FEAT, d, 8'h20 + 8'(d), env.phy.die[d].feature(8'h20 + 8'(d))), 1,
            ctl.opt[IDN_OPT_GET_FEAT].code);
      end else begin
        put(mk(IDN_NOP_RESET, d), 1, ctl.opt[IDN_OPT_RESET].code);
      end
    end
    // Abort of one of the read's tags while its output is paused for another die.
    if (do_abort) begin
      bit paused = 0;
      t0 = env.cyc;
      while (!ra.done && !paused && env.cyc - t0 < 200000) begin
        @(negedge env.vif.clk);
        for (int d = 0; d < ND; d++) if (d != a && env.phy.ce_low[d]) paused = 1;
      end
      if (paused) env.abort(ra.op.tag[$urandom_range(1)]);
    end
    env.wait_idle();
    void'(check_polls($sformatf("chan_bus_poll_rand round %0d", n), ND - 1, 1));
    // Short starts: within ND - 1 sector areas of data (not necessarily inserted: the
    // output may end or be cut first).
    foreach (st_die[k]) begin
      int found = -1;
      foreach (env.phy.blog[i])
      if (found < 0 && !env.phy.blog[i].dout && env.phy.blog[i].die == st_die[k] &&
          env.phy.blog[i].code == st_code[k] && env.phy.blog[i].cyc >= st_cyc[k])
        found = i;
      if (found < 0)
        env.err($sformatf(
                "round %0d: start %02Xh of die %0d not on the bus", n, st_code[k], st_die[k]));
      else if (env.phy.blog[found].nb - st_nb[k] > longint'((ND - 1) * sec_bytes + 8 * NB))
        env.err($sformatf(
                "round %0d: start %02Xh of die %0d after %0d bytes of data output",
                n,
                st_code[k],
                st_die[k],
                env.phy.blog[found].nb - st_nb[k]
                ));
    end
    env.phy.blog.delete();
  endtask

  // Channel reset while the output is paused with an inserted poll. Die y's cache program
  // (no next program) waits for ARDY and is polled at every boundary of die 0's output.
  // Three dies or more: die x's erase never ends and times out; hit when the TIMEOUT event
  // comes with die y's CE# low and its last command a status read (die 0's output paused
  // for the inserted poll). Two dies: die y is the only other die, and a die's timeout is
  // not taken while its own job runs (nor is a job inserted once a timeout is pending), so
  // the cache program itself times out between its inserted polls; hit when the TIMEOUT
  // comes during die 0's output after an inserted poll of die y.
  task reset_try(int unsigned k, output bit hit);
    int unsigned a = 0, y = (ND >= 3) ? 2 : 1, x = 1;
    int unsigned out_cyc;
    idn_chan_op_rec ra, rx, ry;
    idn_smask_t m = '0;
    longint t0, t_out;
    int unsigned n_rd0 = env.n_rst_done;
    int unsigned tmo;
    hit = 0;
    sec_bytes = idn_area_bytes(CFG, CFG.T_MAX);
    sec_cyc = (sec_bytes + NB - 1) / NB;
    env.phy.sect_bytes = sec_bytes;
    out_cyc = 2 * SPP * sec_cyc;
    tmo = 600 + out_cyc / 2 + k * (sec_cyc / 5);
    env.phy.die[a].t_r = 300;
    env.phy.die[y].t_prog = 40000;
    ctl.tim[IDN_TIM_POLL_P] = 200;
    if (ND >= 3) ctl.tmo[IDN_TMO_ERASE] = tmo;
    else ctl.tmo[IDN_TMO_PROG] = tmo;
    apply();
    fill_page(a, 120, 0, k);
    fill_page(a, 120, 1, k);
    ra = mk_read(a, 2'b11, 120, k, smask_of(2'b11, 1'b0), CFG.T_MAX);
    m[0] = 1'b1;
    ry = mk_prog(y, 2'b01, 130, k, m, CFG.T_MAX);
    ry.op.cache = 1;
    env.issue(ry);
    if (ND >= 3) begin
      env.phy.die[x].hang_erase = 1;
      rx = mk(IDN_NOP_ERASE, x, 2'b01, 131);
      rx.expect_timeout = 1;
      env.issue(rx);
    end else begin
      ry.expect_timeout = 1;
      rx = ry;
    end
    env.phy.die[a].n_dout_data = 0;
    env.issue(ra);
    t0 = env.cyc;
    while (env.phy.die[a].n_dout_data == 0 && env.cyc - t0 < 200000) @(negedge env.vif.clk);
    t_out = env.phy.cyc;
    while (rx.n_to == 0 && env.cyc - t0 < 200000) @(negedge env.vif.clk);
    if (rx.n_to == 0) begin
      env.err($sformatf("reset try %0d: no TIMEOUT event", k));
      return;
    end
    if (ND >= 3) begin
      hit = env.phy.ce_low[y] && env.phy.is_status(env.phy.last_cmd[y]);
    end else begin
      foreach (env.phy.blog[i])
      if (!env.phy.blog[i].dout && env.phy.blog[i].die == y && env.phy.blog[i].cyc > t_out &&
          env.phy.is_status(
              env.phy.blog[i].code
          ))
        hit = 1;
    end
    hit = hit && (env.phy.die[a].n_dout_data < ra.nsect * sec_bytes);
    t0  = env.cyc;
    while (env.n_rst_done == n_rd0 && env.cyc - t0 < 400000) @(negedge env.vif.clk);
    if (env.n_rst_done != n_rd0 + 1) env.err($sformatf("reset try %0d: no RESET_DONE", k));
    // Die 0's output ran: its read completes whole before the flush.
    t0 = env.cyc;
    while (!ra.done && env.cyc - t0 < 40000) @(negedge env.vif.clk);
    if (!ra.done || ra.n_dd != 1 || ra.n_jobs != ra.nsect || ra.n_drop != 0)
      env.err($sformatf(
              "reset try %0d: die 0's read: done %0d, DATA_DONE %0d, jobs %0d of %0d (%0d dropped)",
              k,
              ra.done,
              ra.n_dd,
              ra.n_jobs,
              ra.nsect,
              ra.n_drop
              ));
    if (!ra.done) env.give_up(ra);
    if (ND >= 3 && !ry.done) env.give_up(ry);
    env.phy.die[x].hang_erase = 0;
    ctl.tmo[IDN_TMO_ERASE] = 16000000;
    ctl.tmo[IDN_TMO_PROG] = 4000000;
    apply();
    env.wait_idle();
    env.phy.blog.delete();
  endtask

  virtual task body();
    bit hit = 0;
    int unsigned tries = 0;
    if (ND < 2) begin
      env.err("two dies needed");
      return;
    end
    random_timings();
    random_backpressure(30);
    env.bufm.p_ready = 15;  // slow buffer port: credits run out inside sectors
    env.phy.lat = $urandom_range(IDN_PHY_LAT_MAX, 2);
    ctl.tim[IDN_TIM_POLL_R] = 200;
    ctl.tim[IDN_TIM_POLL_P] = 200;
    ctl.tim[IDN_TIM_POLL_E] = 200;
    apply();
    env.max_out = 2;
    env.phy.log_en = 1;
    for (int unsigned n = 0; n < 6; n++) round(n);
    // Channel reset while paused with an inserted poll (fast timings again).
    ctl = reset_ctl();
    fast_dies();
    apply();
    random_backpressure(60);
    while (!hit && tries < 8) begin
      reset_try(tries, hit);
      tries++;
    end
    if (!hit)
      env.err($sformatf("no TIMEOUT came while the output was paused for a poll in %0d tries", tries
              ));
    $display(
        "IDN-MEASURE chan_bus_poll_rand: %0d polls, R/B# to poll worst %0d cycles, %0d above %0s",
        n_chk, worst_lat, n_over, "the measured sector + POLL_INT + 4");
    $display("IDN-MEASURE chan_bus_poll_rand: %0d polls not below the nominal sector + %0s", n_nom,
             "POLL_INT + 4 (sector per round's t)");
    $display("IDN-INFO chan_bus_poll_rand: reset during a paused poll after %0d tries", tries);
    env.phy.log_en = 0;
    // Every die works afterwards.
    for (int d = 0; d < ND; d++) begin
      fill_page(d, 140, 1, 0);
      env.issue(mk_read(d, 2'b10, 140, 0, smask_of(2'b10, 1'b1)));
    end
    env.wait_idle();
  endtask
endclass

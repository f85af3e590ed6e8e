// chan_bus_poll: status polls and short starts of other dies run between the sectors of a die's
// data output. Die 0 reads whole two-plane pages (t = T_MAX), one after the other. Phase A: before
// die 0's read, die 1 programs one sector and (three dies or more) die 2 erases a block and die 3
// reads, with busy times that end during die 0's output. Phases B..: while die 0's output runs, a
// set features, a get features and a reset of one die are issued to the other dies. Last phase
// (three dies or more): every other die erases a block with busy times that end within a few cycles
// of each other during die 0's output, so that several polls fall due at one sector boundary.
// Checks, from the PHY model's bus log and its poll latency records: every short start's first
// command comes within one sector area of die 0's data after it was issued and before die 0's
// output resumes for its last sector (inserted at the next boundary); every status poll of a busy
// period that ended during die 0's output comes within one sector area of data after the die's R/B#
// rise (or its first check, when R/B# rose before it), and its time from then is below one sector's
// output time plus POLL_INT plus the R/B# synchronizer latency (the requirement; the sector is the
// one in progress when the sequencer sees R/B# high, its output time measured by the PHY model from
// its first to its last data-out beat). CE# and timing rules are checked by the PHY model; the
// scoreboard checks every read, program, erase and features result. The worst R/B#-to-poll time is
// printed, with the counts above that bound and above the nominal one (ceil(A / PHY_BEATS) cycles
// per sector). Polls whose dies the sequencer sees ready in the same sector all run at that
// sector's end (no page data between them).
class idn_chan_test_bus_poll extends idn_chan_test;
  int unsigned sec_bytes;  // sector area of die 0's reads
  int unsigned sec_cyc;  // its data output time, ceil(A / PHY_BEATS) cycles
  longint worst_lat;
  int unsigned n_chk;
  int unsigned n_over;  // polls later than the requirement
  int unsigned n_nom;  // polls not below the nominal bound (a sector at the full rate)
  int unsigned n_shared;  // polls at a boundary shared with another die's poll
  // R/B# synchronizer latency of the sequencer chapter: the sequencer sees R/B# high four
  // cycles after the pin.
  localparam int unsigned RB_SYNC = 4;
  // Short starts issued during an output: die, first opcode, page bytes at the issue
  int st_die[$];
  logic [7:0] st_code[$];
  longint st_nb[$];
  longint st_cyc[$];

  function new(idn_chan_env env);
    super.new(env);
  endfunction

  // First check delay after the command (or data beat) that started the busy phase.
  function longint first_delay(logic [7:0] c);
    longint v = ctl.tim[IDN_TIM_POLL_I];
    if (c == ctl.opt[IDN_OPT_PROG_2].code) v = ctl.tim[IDN_TIM_POLL_P];
    else if (c == ctl.opt[IDN_OPT_PROG_2PLANE].code) v = ctl.tim[IDN_TIM_POLL_P];
    else if (c == ctl.opt[IDN_OPT_ERASE_2].code) v = ctl.tim[IDN_TIM_POLL_E];
    else if (c == ctl.opt[IDN_OPT_RESET].code) v = ctl.tim[IDN_TIM_RST];
    else if (c == ctl.opt[IDN_OPT_SET_FEAT].code) v = ctl.tim[IDN_TIM_FEAT];
    if (v < longint'(ctl.tim[IDN_TIM_WB]) + 4) v = longint'(ctl.tim[IDN_TIM_WB]) + 4;
    return v;
  endfunction

  // Checks every poll latency record; max_secs: sector areas of data allowed between the
  // die's ready time and its poll (1: the next boundary); chk_time: the requirement.
  // Returns the number of records checked for the die and first command kind given (any
  // when code is 0).
  function int unsigned check_polls(string what, int unsigned max_secs, bit chk_time, int d = -1,
                                    logic [7:0] code = 8'h00);
    int unsigned n = 0;
    longint at_sect[longint];  // page data bytes before the poll, by its sector's first beat
    foreach (env.phy.plat[i]) begin
      idn_nand_phy::plat_t p = env.phy.plat[i];
      longint sc_first, sc_last;
      longint ready, lat, t_sect, bound;
      if (!p.polled || !p.during || p.conf == ctl.opt[IDN_OPT_CACHE_PROG].code) continue;
      ready = p.rise - p.busy + first_delay(p.conf);
      if (ready < p.rise) ready = p.rise;
      lat = p.poll - ready;
      // Output time of the sector in progress when the sequencer sees the die ready (the
      // next one when that falls between two sectors); the nominal time when the poll came
      // before any further sector ended.
      t_sect = longint'(sec_cyc);
      if (env.phy.sect_at(p.xdie, ready + RB_SYNC, sc_first, sc_last) && sc_last <= p.poll) begin
        t_sect = sc_last - sc_first + 1;
        // Every poll due in this sector runs at its end.
        if (d < 0 && chk_time) begin
          if (!at_sect.exists(sc_first)) begin
            at_sect[sc_first] = p.nb_poll;
          end else if (at_sect[sc_first] != p.nb_poll) begin
            env.err($sformatf(
                    "%s: die %0d (after %02Xh) polled %0d bytes away from a poll due in its sector",
                    what,
                    p.die,
                    p.conf,
                    p.nb_poll - at_sect[sc_first]
                    ));
          end else begin
            n_shared++;
          end
        end
      end
      bound = t_sect + longint'(ctl.tim[IDN_TIM_POLL_I]) + RB_SYNC;
      if (d < 0)
        $display(
            "IDN-INFO poll: die %0d after %02Xh: R/B# %0d ready %0d poll %0d: %0d cyc, bound %0d",
            p.die,
            p.conf,
            p.rise,
            ready,
            p.poll,
            lat,
            bound
        );
      if (d < 0) begin
        n_chk++;
        if (lat > worst_lat) worst_lat = lat;
        if (lat >= longint'(sec_cyc + ctl.tim[IDN_TIM_POLL_I]) + RB_SYNC) n_nom++;
        if (lat >= bound) begin
          n_over++;
          if (chk_time)
            env.err($sformatf(
                    "%s: die %0d (after %02Xh) polled %0d cycles after R/B#, %0d required",
                    what,
                    p.die,
                    p.conf,
                    lat,
                    bound
                    ));
        end
        // Page bytes since the ready time (when R/B# rose after the first check).
        if (ready == p.rise && p.nb_poll - p.nb_rise > longint'(max_secs * sec_bytes + 8 * NB))
          env.err($sformatf(
                  "%s: die %0d (after %02Xh) polled after %0d bytes of data output, %0d allowed",
                  what,
                  p.die,
                  p.conf,
                  p.nb_poll - p.nb_rise,
                  max_secs * sec_bytes + 8 * NB
                  ));
      end else if (p.die == d && p.conf == code) begin
        n++;
      end
    end
    return n;
  endfunction

  // Waits until die 0's data output of its current read has sent k sector areas.
  task wait_secs(int unsigned k);
    longint t0 = env.cyc;
    while (env.phy.die[0].n_dout_data < k * sec_bytes && env.cyc - t0 < 200000)
      @(negedge env.vif.clk);
  endtask

  // Issues a short operation to die d during die 0's output and notes its issue point.
  function void short_op(idn_chan_op_rec r, logic [7:0] code);
    st_die.push_back(r.op.ldie);
    st_code.push_back(code);
    st_nb.push_back(env.phy.n_pgb);
    st_cyc.push_back(env.phy.cyc);
    env.issue(r);
  endfunction

  // Every short start noted: its first command within one sector area of data, while die
  // 0's output still had data to send.
  function void check_starts(string what);
    foreach (st_die[k]) begin
      int found = -1;
      foreach (env.phy.blog[i])
      if (found < 0 && !env.phy.blog[i].dout && env.phy.blog[i].die == st_die[k] &&
          env.phy.blog[i].code == st_code[k] && env.phy.blog[i].cyc >= st_cyc[k])
        found = i;
      if (found < 0) begin
        env.err($sformatf("%s: start %02Xh of die %0d not on the bus", what, st_code[k], st_die[k]
                ));
        continue;
      end
      if (env.phy.blog[found].nb - st_nb[k] > longint'(sec_bytes + 8 * NB))
        env.err($sformatf(
                "%s: start %02Xh of die %0d after %0d bytes of data output, %0d allowed",
                what,
                st_code[k],
                st_die[k],
                env.phy.blog[found].nb - st_nb[k],
                sec_bytes + 8 * NB
                ));
      // Inserted: die 0 outputs page data after it within the same read.
      begin
        bit resumed = 0;
        for (int i = found + 1; i < env.phy.blog.size() && !resumed; i++) begin
          if (env.phy.blog[i].die != 0) continue;
          if (env.phy.blog[i].dout) resumed = 1;
          else if (env.phy.blog[i].code == ctl.opt[IDN_OPT_READ_1].code) break;
        end
        if (!resumed)
          env.err($sformatf(
                  "%s: start %02Xh of die %0d not inserted into die 0's output",
                  what,
                  st_code[k],
                  st_die[k]
                  ));
      end
    end
  endfunction

  function idn_chan_op_rec rd0(int unsigned pg);
    fill_page(0, 30, 0, pg);
    fill_page(0, 30, 1, pg);
    return mk_read(0, 2'b11, 30, pg, smask_of(2'b11, 1'b0), CFG.T_MAX);
  endfunction

  function idn_chan_op_rec feat(idn_pkg::idn_nop_e k, int unsigned d, logic [7:0] fa,
                                logic [31:0] fv);
    idn_chan_op_rec r = mk(k, d);
    r.op.feat_addr = fa;
    r.op.feat_data = fv;
    if (k == IDN_NOP_GET_FEAT) begin
      r.chk_result = 1;
      r.exp_result = fv;
    end
    return r;
  endfunction

  task run_read0(idn_chan_op_rec r);
    longint t0;
    env.phy.die[0].n_dout_data = 0;
    env.issue(r);
    t0 = env.cyc;
    while (env.phy.die[0].n_dout_data == 0 && env.cyc - t0 < 100000) @(negedge env.vif.clk);
    if (env.phy.die[0].n_dout_data == 0) env.err("die 0: no data output");
  endtask

  virtual task body();
    int unsigned nsec = 2 * SPP;
    int unsigned out_cyc;
    idn_chan_op_rec r0;
    logic [7:0] fa = 8'h5A;
    logic [31:0] fv = $urandom;
    int unsigned fd = (ND >= 3) ? 2 : 1;  // die of the features
    int unsigned rd = (ND >= 4) ? 3 : 1;  // die of the reset
    if (ND < 2) begin
      env.err("two dies needed");
      return;
    end
    sec_bytes = idn_area_bytes(CFG, CFG.T_MAX);
    sec_cyc = (sec_bytes + NB - 1) / NB;
    out_cyc = nsec * sec_cyc;
    env.max_out = 2;
    env.phy.log_en = 1;
    env.phy.sect_bytes = sec_bytes;
    // Die 0's tR short; the other dies' busy ends fall into die 0's output.
    env.phy.die[0].t_r = 300;
    env.phy.die[1].t_prog = 450 + out_cyc / 3;
    ctl.tim[IDN_TIM_POLL_P] = 400;
    if (ND >= 3) env.phy.die[2].t_bers = 900 + out_cyc / 2;
    ctl.tim[IDN_TIM_POLL_E] = 400;
    if (ND >= 4) env.phy.die[3].t_r = 900 + 3 * out_cyc / 4;
    // The reset's first check well inside one output of the boot configuration.
    env.phy.die[rd].t_rst = 250;
    ctl.tim[IDN_TIM_RST]  = 300;
    apply();
    // Phase A: program, erase, read of the other dies, then die 0's read.
    begin
      idn_smask_t m = '0;
      m[0] = 1'b1;
      env.issue(mk_prog(1, 2'b01, 31, 0, m, CFG.T_MAX));
    end
    if (ND >= 3) begin
      fill_page(2, 32, 0, 0);
      env.issue(mk(IDN_NOP_ERASE, 2, 2'b01, 32));
    end
    if (ND >= 4) begin
      fill_page(3, 33, 0, 1);
      env.issue(mk_read(3, 2'b01, 33, 1, smask_of(2'b01, 1'b1)));
    end
    r0 = rd0(0);
    run_read0(r0);
    env.wait_idle();
    // Phase B: set features while die 0's output runs; then get features and the reset.
    r0 = rd0(1);
    run_read0(r0);
    wait_secs(1);
    short_op(feat(IDN_NOP_SET_FEAT, fd, fa, fv), ctl.opt[IDN_OPT_SET_FEAT].code);
    if (ND >= 4) begin
      wait_secs(nsec / 2);
      short_op(mk(IDN_NOP_RESET, rd), ctl.opt[IDN_OPT_RESET].code);
    end
    env.wait_idle();
    r0 = rd0(2);
    run_read0(r0);
    wait_secs(1);
    short_op(feat(IDN_NOP_GET_FEAT, fd, fa, fv), ctl.opt[IDN_OPT_GET_FEAT].code);
    if (ND < 4) begin
      env.wait_idle();
      r0 = rd0(3);
      run_read0(r0);
      wait_secs(1);
      short_op(mk(IDN_NOP_RESET, rd), ctl.opt[IDN_OPT_RESET].code);
    end
    env.wait_idle();
    check_starts("chan_bus_poll");
    void'(check_polls("chan_bus_poll", 1, 1));
    if (check_polls("", 1, 1, 1, ctl.opt[IDN_OPT_PROG_2].code) != 1)
      env.err("program of die 1: no status poll during die 0's output");
    if (ND >= 3 && check_polls("", 1, 1, 2, ctl.opt[IDN_OPT_ERASE_2].code) != 1)
      env.err("erase of die 2: no status poll during die 0's output");
    if (check_polls("", 1, 1, fd, ctl.opt[IDN_OPT_SET_FEAT].code) != 1)
      env.err("set features: no status poll during die 0's output");
    if (check_polls("", 1, 1, rd, ctl.opt[IDN_OPT_RESET].code) != 1)
      env.err("reset: no status poll during die 0's output");
    // Last phase: erases of every other die ending together during die 0's output.
    if (ND >= 3) begin
      env.phy.plat.delete();
      n_shared = 0;
      for (int d = 1; d < ND; d++) begin
        // Later issue, shorter busy time: the ends come closer together.
        env.phy.die[d].t_bers = 900 + out_cyc / 2 + (ND - d) * 20;
        env.issue(mk(IDN_NOP_ERASE, d, 2'b01, 40 + d));
      end
      r0 = rd0(4);
      run_read0(r0);
      env.wait_idle();
      void'(check_polls("chan_bus_poll erases", 1, 1));
      if (n_shared == 0) env.err("erases: no two status polls at one sector boundary");
      $display("IDN-INFO chan_bus_poll: %0d polls at a boundary shared with another poll",
               n_shared);
    end
    $display(
        "IDN-MEASURE chan_bus_poll: %0d polls, R/B# to poll worst %0d cycles, %0d not below %0s",
        n_chk, worst_lat, n_over, "the measured sector + POLL_INT + 4");
    $display("IDN-MEASURE chan_bus_poll: %0d polls not below the nominal %0d + %0d + %0d", n_nom,
             sec_cyc, ctl.tim[IDN_TIM_POLL_I], RB_SYNC);
    env.phy.log_en = 0;
  endtask
endclass

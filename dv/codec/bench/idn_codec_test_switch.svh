// idn_codec_test_switch: a lane's switch from one decode sector to the next when the next job
// arrives while the lane streams the last units of the previous one; no back-pressure. Per
// job of a lane taken into its queue (cycle p, lane probe) before the lane's previous job's
// last unit (cycle e): gap = first unit f - e - 1, offset o = e - p.
// (0) L0, the cycles from a job taken by an idle lane to its first unit (the read latency),
//     measured on lone sectors at several t.
// (a) Offsets: NUM_LANES sectors start together (every lane streams, all end within a few
//     cycles), then one sector arrives at every offset from L0 + three buffer words of
//     units down to none before their ends; t switches between T_MAX, T_MIN and random.
//     Checks: f = max(e + 1, p + L0) for every switch (nothing beyond the read latency) and
//     a zero gap at every offset o >= L0 - 1.
// (b) Lane choice (more than one lane): one lane a few cycles from the end of its sector,
//     the others about half a sector from theirs when a sector arrives. Check: its gap is
//     zero (it goes to a lane that reads its words before its previous job's last unit).
// (c) Lane choice behind a queued job (more than one lane): one lane a few cycles from the
//     end of its only sector, whose words are all requested; every other lane streams one
//     sector (about half a sector from its end) with a second one queued behind it, taken
//     while their read sides still read their only job. One more sector arrives 1 to 4
//     cycles before the first lane's end. Check: every gap is zero (the sector goes to a
//     lane with a job queued, whose queue has room for a third: a whole sector of units
//     ahead of it).
// Printed: the largest gap at offsets below L0 - 1, where no lane was left that could read
// the words in time (the remaining gap, L0 - 1 - o).
class idn_codec_test_switch extends idn_codec_test;
  localparam int unsigned MAX_WAIT = 20000;
  localparam int unsigned NB = 8;  // lane choice rounds
  int unsigned l0;
  int unsigned nsw;
  int unsigned nzero;
  int unsigned max_short;
  int unsigned njob;

  function new(idn_codec_env env, string name);
    super.new(env, name);
    njob = 0;
  endfunction

  // LANE_W-bit units of a sector (the stored stream with its leading pad), from the reference
  function int unsigned sec_units(int unsigned t);
    idn_ref_pkg::idn_ref_bch code;
    code = env.sec.code(t);
    return (code.n_st + CFG.LANE_W - 1) / CFG.LANE_W;
  endfunction

  // t switching from job to job: T_MAX, T_MIN, random
  function int unsigned t_of(int unsigned k);
    case (k % 3)
      0: return CFG.T_MAX;
      1: return CFG.T_MIN;
      default: return rand_t();
    endcase
  endfunction

  task job(int unsigned t);
    env.dec_random(t, t / 2, 1'b0, njob % CFG.NUM_TAGS, njob % 32);
    njob++;
  endtask

  task wait_first(int unsigned n);
    longint t0;
    t0 = env.vif.cycle;
    while (idn_codec_lane_probe::n_first() < n) begin
      @(negedge env.vif.clk);
      if (env.vif.cycle - t0 > MAX_WAIT) begin
        env.sb.error("switch: a job's first unit not seen");
        return;
      end
    end
  endtask

  task wait_until(longint c);
    while (env.vif.cycle < c) @(negedge env.vif.clk);
  endtask

  // Earliest predicted last unit of the jobs started since the first counts nf0
  function longint first_end(int unsigned nf0[NL], int unsigned u);
    longint e;
    e = -1;
    for (int l = 0; l < NL; l++) begin
      if (idn_codec_lane_probe::first_cyc[l].size() > nf0[l]) begin
        longint el;
        el = idn_codec_lane_probe::first_cyc[l][$] + longint'(u) - 1;
        if (e < 0 || el < e) e = el;
      end
    end
    return e;
  endfunction

  // Every switch recorded by the probe; zero_all: every gap must be zero.
  function void eval(string part, bit zero_all);
    for (int l = 0; l < NL; l++) begin
      for (int k = 1; k < idn_codec_lane_probe::first_cyc[l].size(); k++) begin
        longint p;
        longint e;
        longint f;
        longint o;
        longint gap;
        longint ideal;
        p = idn_codec_lane_probe::push_cyc[l][k];
        e = idn_codec_lane_probe::last_cyc[l][k-1];
        f = idn_codec_lane_probe::first_cyc[l][k];
        if (p > e) continue;  // taken after the previous job's last unit: a start, no switch
        o = e - p;
        gap = f - e - 1;
        ideal = (e + 1 > p + l0) ? e + 1 : p + l0;
        nsw++;
        if (gap == 0) nzero++;
        $display("%s: (%s) lane %0d switch: job taken %0d cycles before the last unit, gap %0d",
                 name, part, l, o, gap);
        if (f > ideal)
          env.sb.error($sformatf(
                       "switch (%s): lane %0d first unit at %0d, the read latency allows %0d",
                       part,
                       l,
                       f,
                       ideal
                       ));
        if ((zero_all || o >= longint'(l0) - 1) && gap != 0)
          env.sb.error(
              $sformatf(
              "switch (%s): lane %0d gap of %0d cycles, job taken %0d cycles early", part, l, gap, o
              ));
        if (o < longint'(l0) - 1 && gap > max_short) max_short = int'(gap);
      end
    end
  endfunction

  virtual task body();
    int unsigned nf0[NL];
    int unsigned lmin;
    int unsigned dmax;
    longint e;
    env.pressure(100, 100, 0);
    nsw = 0;
    nzero = 0;
    max_short = 0;
    // (0) read latency of a lone sector
    idn_codec_lane_probe::clear();
    for (int k = 0; k < 3; k++) begin
      job(t_of(k));
      env.drain(MAX_WAIT, "lone sector");
    end
    l0   = 0;
    lmin = 1 << 30;
    for (int l = 0; l < NL; l++) begin
      foreach (idn_codec_lane_probe::first_cyc[l][k]) begin
        int unsigned d;
        d = int'(idn_codec_lane_probe::first_cyc[l][k] - idn_codec_lane_probe::push_cyc[l][k]);
        if (d > l0) l0 = d;
        if (d < lmin) lmin = d;
      end
    end
    $display("%s: job taken by an idle lane to its first unit: %0d .. %0d cycles", name, lmin, l0);
    if (l0 == 0) env.sb.error("switch: no lone sector measured");
    // (a) arrival offsets
    idn_codec_lane_probe::clear();
    dmax = l0 + 3 * (CFG.AXI_DW / CFG.LANE_W);
    for (int d = int'(dmax); d >= 0; d--) begin
      int unsigned ta;
      int unsigned tb;
      ta = t_of(d);
      tb = t_of(d + 1);
      for (int l = 0; l < NL; l++) nf0[l] = idn_codec_lane_probe::first_cyc[l].size();
      for (int l = 0; l < NL; l++) job(ta);
      wait_first(idn_codec_lane_probe::n_first() + NL);
      e = first_end(nf0, sec_units(ta));
      // a job queued at a negedge is taken by a lane at the second posedge after it
      wait_until(e - longint'(d) - 1);
      job(tb);
      env.drain(MAX_WAIT, "switch offsets");
    end
    eval("offsets", 1'b0);
    // (b) lane choice
    if (NL > 1) begin
      idn_codec_lane_probe::clear();
      for (int i = 0; i < NB; i++) begin
        int unsigned ta;
        ta = t_of(i);
        for (int l = 0; l < NL; l++) nf0[l] = idn_codec_lane_probe::first_cyc[l].size();
        job(ta);
        wait_first(idn_codec_lane_probe::n_first() + 1);
        e = first_end(nf0, sec_units(ta));
        wait_until(e - longint'(sec_units(CFG.T_MAX) / 2));
        for (int l = 1; l < NL; l++) job(CFG.T_MAX);
        wait_until(e - longint'(i % 4) - 1);
        job(t_of(i + 1));
        env.drain(MAX_WAIT, "lane choice");
      end
      eval("lane choice", 1'b1);
    end
    // (c) lane choice behind a queued job
    if (NL > 1) begin
      int unsigned uw;
      uw = CFG.AXI_DW / CFG.LANE_W;
      idn_codec_lane_probe::clear();
      for (int i = 0; i < NB; i++) begin
        int unsigned ta;
        ta = t_of(i);
        for (int l = 0; l < NL; l++) nf0[l] = idn_codec_lane_probe::first_cyc[l].size();
        job(ta);
        wait_first(idn_codec_lane_probe::n_first() + 1);
        e = first_end(nf0, sec_units(ta));
        wait_until(e - longint'(sec_units(CFG.T_MAX) / 2));
        for (int l = 1; l < NL; l++) job(CFG.T_MAX);
        // Taken when fewer than two words of units are left on the first lane: its last
        // word is requested (at full rate the word FIFO holds the rest).
        wait_until(e - longint'(uw) - 5);
        for (int l = 1; l < NL; l++) job(CFG.T_MAX);
        wait_until(e - longint'(i % 4) - 1);
        job(t_of(i + 1));
        env.drain(MAX_WAIT, "lane choice behind a queued job");
      end
      eval("queued", 1'b1);
    end
    $display("IDN-MEAS %s lane switch: %0d switches, %0d without gap; %s %0d cycles %s", name, nsw,
             nzero, "gap 0 when the job is taken at least L0 - 1 =", l0 - 1,
             $sformatf("before the last unit; largest gap for a later job %0d", max_short));
    if (nsw == 0) env.sb.error("switch: no switch measured");
  endtask
endclass

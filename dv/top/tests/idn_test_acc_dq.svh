// idn_test_acc_dq: acceptance measurement 2 of the test plan. Datacenter, t = 40: random 4 KiB
// reads (four sectors) of data programmed beforehand at t = 40: on every die, PAGES pages of
// both planes each get one four-sector region at a random first sector; each read takes one
// of the die's regions at random. One read outstanding per die, posted again as it
// completes (the firmware reaps on the completion interrupt, coalescing count 1),
// die tR 4,000 cycles, fixed AXI latency of 100 core cycles, every ready high. After WARM
// cycles, DQ_BUSY of every channel is read at the start and at the end of a WINDOW-cycle
// window; the PHY models count the same cycles independently (their we/re cycles). Target:
// at least 80% for every channel; the two counts must agree. Accounting (printed): every
// cycle of the window per channel, from the pins and the dies' states (see the test plan).
// +t=N: read strength; +erased=1: read never programmed pages; +fw_poll=1: the firmware
// polls its completion rings every host cycle once the rings are set up (for comparisons).
class idn_test_acc_dq extends idn_test_base;
  localparam longint WINDOW = 20000;
  localparam longint WARM = 30000;
  localparam longint MARGIN = 2000;  // pin log cycles kept before and after the window
  localparam longint DRAIN = 8000;  // reads go on after the window until their stamps exist
  localparam int unsigned PAGES = 2;
  localparam int unsigned BLK = 40;
  localparam real TARGET = 0.80;
  localparam int unsigned TOL = 20;  // DQ_BUSY against the PHY model count, cycles
  localparam int unsigned NCAT = 16;
  bit stop = 0;
  int unsigned t_rd;
  bit erased = 0;
  bit fw_poll = 0;
  // Read records: command, die and its bus stamps (core cycles, -1 none)
  idn_cmd r_c[$];
  int unsigned r_die[$];
  longint r_cmd0[$], r_conf[$], r_rdy[$], r_do0[$], r_do1[$];
  int cur[NUM_DIES];
  int rec_of[NUM_DIES][$];  // records of each die in order
  int unsigned reg_pg[NUM_DIES][$], reg_pl[NUM_DIES][$], reg_first[NUM_DIES][$];  // regions
  // Pin log per channel: kind (0 idle, 1 data out, 2 command/address, 3 data in)
  bit rec_on = 0;
  longint log0;
  byte unsigned pk[NUM_CH][$];
  longint h0, c0;  // memory model host cycle and core cycle sampled together

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    t_rd = (CFG.T_MAX >= 40) ? 40 : CFG.T_MAX;
    if ($value$plusargs("t=%d", t_rd));
    if ($value$plusargs("erased=%d", erased));
    if ($value$plusargs("fw_poll=%d", fw_poll));
    env.cfg.fixed_lat = 1;
    env.cfg.fixed_lat_cyc = 125;  // 100 core cycles (host 2.0 ns, core 2.5 ns)
    env.cfg.backpressure(100);
    env.cfg.sq_log2 = 7;
    env.set_watchdog(3_000_000);
    foreach (cur[d]) cur[d] = -1;
  endfunction

  task die_loop(int unsigned d);
    idn_cmd c;
    int unsigned spp4 = (4096 / S < SPP) ? 4096 / S : SPP;
    while (!stop) begin
      int unsigned p = CFG.PLANES > 1 ? $urandom_range(1, 0) : 0;
      int unsigned first = $urandom_range(SPP - spp4, 0);
      int unsigned blk = erased ? 50 + $urandom_range(7, 0) : BLK;
      int unsigned pg = $urandom_range(200, 0);
      logic [31:0] m;
      if (!erased) begin
        int unsigned k = $urandom_range(reg_pg[d].size() - 1, 0);
        pg = reg_pg[d][k];
        p = reg_pl[d][k];
        first = reg_first[d][k];
      end
      m = ((32'(1) << spp4) - 1) << (first + IDN_SPP_MAX * p);
      c = mk(IDN_OPC_READ, d, 2'(1 << p), blk, pg, m, t_rd);
      r_c.push_back(c);
      r_die.push_back(d);
      r_cmd0.push_back(-1);
      r_conf.push_back(-1);
      r_rdy.push_back(-1);
      r_do0.push_back(-1);
      r_do1.push_back(-1);
      cur[d] = r_c.size() - 1;
      rec_of[d].push_back(r_c.size() - 1);
      env.fw.submit(c, d % 4);
      wait_done(c);
    end
  endtask

  // Pins of every channel each core cycle (sampled at the falling edge, as the PHY model).
  task monitor();
    forever begin
      @(negedge env.evif.clk_core);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        idn_nand_pkg::phy_req_t r = env.phy[ch].vif.req;
        int sel = -1;
        bit anyw = |r.we;
        bit anyr = |r.re;
        byte unsigned kind = anyr ? 1 : (anyw && (r.cle || r.ale)) ? 2 : anyw ? 3 : 0;
        longint cyc = env.evif.ccyc;
        for (int d = 0; d < DPC; d++) if (!r.ce_n[d]) sel = d;
        if (sel >= 0 && cur[ch*DPC+sel] >= 0) begin
          int k = cur[ch*DPC+sel];
          if (anyw && r.cle) begin
            logic [7:0] b = '0;
            for (int i = 0; i < CFG.PHY_BEATS; i++) if (r.we[i]) b = r.dq[i];
            if (b == 8'h00 && r_cmd0[k] < 0) r_cmd0[k] = cyc;
            if (b == 8'h30 && r_cmd0[k] >= 0 && r_conf[k] < 0) r_conf[k] = cyc;
          end
          if (anyr && r_conf[k] >= 0) begin
            if (r_do0[k] < 0) r_do0[k] = cyc;
            r_do1[k] = cyc;
          end
        end
        for (int d = 0; d < DPC; d++) begin
          int k = cur[ch*DPC+d];
          if (k >= 0 && r_conf[k] >= 0 && r_rdy[k] < 0 && cyc > r_conf[k] + 2 &&
              env.phy[ch].die[d].ready())
            r_rdy[k] = cyc;
        end
        if (rec_on) pk[ch].push_back(kind);
      end
    end
  endtask

  function longint conv(longint h);  // memory model host cycle to core cycle
    return c0 + (h - h0) * 4 / 5;
  endfunction

  // Stamps of a record from the unit probe and the scoreboard (core cycles, -1 none):
  // 0 submit, 1 accepted by the scheduler, 2 offered to the channel, 3 taken, 4 first command
  // beat, 5 confirm, 6 die ready, 7 first data out, 8 last data out, 9 last sector result,
  // 10 last data write response, 11 completion AW, 12 reaped.
  function void stamps(int k, output longint s[13]);
    idn_cmd c = r_c[k];
    int unsigned ch = r_die[k] / DPC;
    idn_unit_probe::sres_t q[$];
    foreach (s[i]) s[i] = -1;
    s[0] = c.submit_cyc;
    foreach (idn_unit_probe::chev[i]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[i];
      if (e.cyc < s[0] || e.tag0 != c.tag) continue;
      if (e.what == 2 && s[1] < 0) s[1] = e.cyc;
      if (e.what == 3 && e.ch == ch && s[1] >= 0 && s[2] < 0) s[2] = e.cyc;
      if (e.what == 0 && e.ch == ch && s[2] >= 0 && s[3] < 0) s[3] = e.cyc;
    end
    s[4] = r_cmd0[k];
    s[5] = r_conf[k];
    s[6] = r_rdy[k];
    s[7] = r_do0[k];
    s[8] = r_do1[k];
    if (c.done) begin
      idn_unit_probe::results(c.tag, c.submit_cyc, c.cpl_cyc, q);
      foreach (q[i]) if (q[i].cyc > s[9]) s[9] = q[i].cyc;
      s[10] = conv(c.data_b_last);
      s[11] = conv(c.cpl_aw_cyc);
      s[12] = c.cpl_cyc;
    end
  endfunction

  // Accounting of the window cycles of one channel into categories (names in body()), and
  // the round-trip segments of the reads whose first command beat is in the window.
  function void account(int unsigned ch, longint ws, inout real cat[NCAT], inout real rt[14],
                        inout int unsigned nrt);
    longint st[DPC][$];  // per die: 13 stamps per record, records in order
    int unsigned nr[DPC];
    longint n = pk[ch].size();
    for (int d = 0; d < DPC; d++) begin
      int unsigned g = ch * DPC + d;
      nr[d] = rec_of[g].size();
      for (int j = 0; j < rec_of[g].size(); j++) begin
        longint s[13];
        stamps(rec_of[g][j], s);
        for (int i = 0; i < 13; i++) st[d].push_back(s[i]);
      end
    end
    for (int d = 0; d < DPC; d++)
    for (int j = 0; j + 1 < nr[d]; j++) begin
      longint a = 13 * j, b = 13 * (j + 1);
      bit ok = st[d][a+4] >= ws && st[d][a+4] < ws + WINDOW;
      for (int i = 4; i < 13; i++) ok &= st[d][a+i] >= 0;
      for (int i = 0; i < 5; i++) ok &= st[d][b+i] >= 0;
      if (!ok) continue;
      for (int i = 4; i < 12; i++) rt[i-4] += real'(st[d][a+i+1] - st[d][a+i]);
      rt[8] += real'(st[d][b] - st[d][a+12]);
      for (int i = 0; i < 4; i++) rt[9+i] += real'(st[d][b+i+1] - st[d][b+i]);
      rt[13] += real'(st[d][b+4] - st[d][a+4]);
      nrt++;
    end
    for (longint x = ws; x < ws + WINDOW; x++) begin
      longint i = x - log0;
      bit work = 0;
      int unsigned nhost = 0;
      int hstage[DPC];
      if (i < 0 || i >= n) continue;
      if (pk[ch][i] == 1) begin
        cat[0] += 1.0;
        continue;
      end
      if (pk[ch][i] != 0) begin
        cat[1] += 1.0;
        continue;
      end
      // Die states at x: the last record taken by the channel at or before x
      for (int d = 0; d < DPC; d++) begin
        int jp = -1;
        longint a;
        hstage[d] = -1;
        for (int j = 0; j < nr[d]; j++) if (st[d][13*j+3] >= 0 && st[d][13*j+3] <= x) jp = j;
        a = 13 * jp;
        if (jp >= 0 && st[d][a+5] >= 0 && x >= st[d][a+5] && (st[d][a+6] < 0 || x < st[d][a+6]))
          ;  // in tR
        else if (jp >= 0 && (st[d][a+5] < 0 || x < st[d][a+5] || (st[d][a+6] >= 0 &&
                 x >= st[d][a+6] && (st[d][a+8] < 0 || x <= st[d][a+8]))))
          work = 1;  // start pending on the channel, or ready with data to output
        else begin
          // Host path: after the data output of record jp, before record jp + 1 is taken
          longint b[9];
          nhost++;
          for (int q = 0; q < 9; q++) b[q] = -1;
          if (jp >= 0) for (int q = 0; q < 5; q++) b[q] = st[d][a+8+q];
          if (jp + 1 < nr[d]) for (int q = 0; q < 4; q++) b[5+q] = st[d][13*(jp+1)+q];
          hstage[d] = 15;
          for (int q = 0; q < 8; q++) if (b[q] >= 0 && x >= b[q]) hstage[d] = 7 + q;
        end
      end
      if (work) begin
        // Protocol gap: kinds of the previous and the next beat on the pins
        int pv = 0, nx = 0;
        for (longint y = i - 1; y >= 0; y--)
        if (pk[ch][y] != 0) begin
          pv = pk[ch][y];
          break;
        end
        for (longint y = i + 1; y < n; y++)
        if (pk[ch][y] != 0) begin
          nx = pk[ch][y];
          break;
        end
        if (pv == 1 && nx == 1) cat[2] += 1.0;
        else if (pv == 1 && nx == 2) cat[3] += 1.0;
        else if (pv == 2 && nx == 2) cat[4] += 1.0;
        else if (pv == 2 && nx == 1) cat[5] += 1.0;
        else cat[15] += 1.0;
      end else if (nhost == 0) cat[6] += 1.0;
      else for (int d = 0; d < DPC; d++) if (hstage[d] >= 0) cat[hstage[d]] += 1.0 / real'(nhost);
    end
  endfunction

  task body();
    string cname[NCAT] = '{
        "data out",
        "command/address",
        "gap data-data (credits, die switch)",
        "gap data-cmd (T_RHW, T_CH/T_CS)",
        "gap cmd-cmd (T_CA, T_WB)",
        "gap cmd-data (T_WHR, T_CCS)",
        "all dies in tR",
        "host path: decode",
        "host path: DMA data write to B",
        "host path: data B to completion AW",
        "host path: completion AW to reaped",
        "host path: firmware repost",
        "host path: SQ fetch, front end",
        "host path: scheduler",
        "host path: channel take",
        "other"
    };
    string sname[14] = '{
        "first command beat to confirm",
        "confirm to die ready (tR)",
        "die ready to first data out",
        "first to last data out",
        "last data out to last sector result",
        "last sector result to last data write B",
        "last data write B to completion AW",
        "completion AW to reaped",
        "reaped to next submit",
        "submit to scheduler accept",
        "scheduler accept to channel offer",
        "channel offer to take",
        "channel take to first command beat",
        "round trip"
    };
    logic [31:0] va[NUM_CH], vb[NUM_CH];
    longint ta[NUM_CH], tb[NUM_CH], pa[NUM_CH], pb[NUM_CH];
    real worst = 1.0, worst_phy = 1.0;
    longint ws;
    idn_cmd c;
    if (fw_poll) begin
      // From here on (the rings are set up): the reaper leaves its interrupt wait after one
      // quiet cycle and polls every host cycle.
      env.cfg.poll_slow = 1;
      env.cfg.poll_int  = 1;
      env.cfg.use_irq   = 0;
    end
    fast_nand(4000, 1500, 4000);
    if (!erased) begin
      // One two-plane program per page and die: a four-sector region in each plane
      int unsigned spp4 = (4096 / S < SPP) ? 4096 / S : SPP;
      for (int pg = 0; pg < PAGES; pg++)
      for (int d = 0; d < NUM_DIES; d++) begin
        logic [31:0] m = '0;
        int unsigned np = CFG.PLANES > 1 ? 2 : 1;
        for (int p = 0; p < np; p++) begin
          int unsigned first = $urandom_range(SPP - spp4, 0);
          m |= ((32'(1) << spp4) - 1) << (first + IDN_SPP_MAX * p);
          reg_pg[d].push_back(pg);
          reg_pl[d].push_back(p);
          reg_first[d].push_back(first);
        end
        c = mk(IDN_OPC_PROGRAM, d, np > 1 ? 2'b11 : 2'b01, BLK, pg, m, t_rd);
        env.fw.submit(c, d % 4);
      end
      env.fw.wait_idle(2_000_000);
    end
    fork
      monitor();
    join_none
    for (int d = 0; d < NUM_DIES; d++) begin
      automatic int unsigned dd = d;
      fork
        die_loop(dd);
      join_none
    end
    env.wait_core(WARM - MARGIN);
    log0   = env.evif.ccyc + 1;
    rec_on = 1;
    env.wait_core(MARGIN);
    h0 = env.mem.cyc;
    c0 = env.evif.ccyc;
    // Window: each channel's counter read at its start and end (reads in the same order, so
    // every channel's window spans the same cycles as the PHY model counts beside it).
    ws = env.evif.ccyc;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.regs.read(idn_reg_model::DQ_BUSY + 16'(4 * ch), va[ch]);
      ta[ch] = env.evif.ccyc;
      pa[ch] = env.phy[ch].n_busy;
    end
    while (env.evif.ccyc < ws + WINDOW) @(negedge env.evif.clk_core);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      env.regs.read(idn_reg_model::DQ_BUSY + 16'(4 * ch), vb[ch]);
      tb[ch] = env.evif.ccyc;
      pb[ch] = env.phy[ch].n_busy;
    end
    env.wait_core(DRAIN);
    rec_on = 0;
    stop   = 1;
    $display("IDN-MEASURE acc_dq_busy conditions: t = %0d, %s, %s, tR 4000, AXI latency 100", t_rd,
             erased ? "erased pages" : "programmed pages",
             fw_poll ? "firmware polling every host cycle" : "firmware on the interrupt");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint w = tb[ch] - ta[ch];
      longint dv = longint'(vb[ch] - va[ch]);
      longint dp = pb[ch] - pa[ch];
      real f = real'(dv) / real'(w);
      real fp = real'(dp) / real'(w);
      $display("IDN-MEASURE acc_dq_busy ch%0d: DQ_BUSY %0d of %0d cycles = %0.1f%%, %s", ch, dv, w,
               100.0 * f, $sformatf("PHY model %0d = %0.1f%%", dp, 100.0 * fp));
      if (f < worst) worst = f;
      if (fp < worst_phy) worst_phy = fp;
      if (dv > dp + TOL || dp > dv + TOL)
        idn_env_log::err(
            "acc", $sformatf(
            "ch%0d: DQ_BUSY %0d and PHY model count %0d differ by more than %0d", ch, dv, dp, TOL));
    end
    $display(
        "IDN-MEASURE acc_dq_busy: worst channel %0.1f%% (PHY model %0.1f%%, target >= %0.0f%%)",
        100.0 * worst, 100.0 * worst_phy, 100.0 * TARGET);
    // Accounting
    begin
      real tot[NCAT], rts[14];
      int unsigned nrt = 0;
      foreach (tot[i]) tot[i] = 0.0;
      foreach (rts[i]) rts[i] = 0.0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        real cat[NCAT];
        string l = "";
        foreach (cat[i]) cat[i] = 0.0;
        account(ch, ws, cat, rts, nrt);
        foreach (cat[i]) begin
          tot[i] += cat[i];
          l = {l, $sformatf(" %0.0f", cat[i])};
        end
        $display("IDN-MEASURE acc_dq_acct ch%0d:%s", ch, l);
      end
      foreach (tot[i])
      $display(
          "IDN-MEASURE acc_dq_acct %s: %0.1f cycles per channel = %0.1f%%",
          cname[i],
          tot[i] / NUM_CH,
          100.0 * tot[i] / NUM_CH / WINDOW
      );
      if (nrt != 0)
        foreach (rts[i])
        $display(
            "IDN-MEASURE acc_dq_rt %s: %0.1f cycles (mean of %0d reads)",
            sname[i],
            rts[i] / nrt,
            nrt
        );
    end
    if (worst < TARGET)
      idn_env_log::err("acc", $sformatf(
                       "DQ busy %0.1f%% below %0.0f%%", 100.0 * worst, 100.0 * TARGET));
  endtask
endclass

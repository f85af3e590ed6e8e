// sched_test: builds the models around the scheduler, programs the control registers, runs
// the directed read priority phase (optional), the random phase (with a reset under traffic
// when asked) and the drain, and checks the end state: every command finished exactly once,
// every credit back, every event forwarded, and the features exercised.
class sched_test;
  virtual idn_sched_if #(.NCH(CFG.NUM_CH), .ND(NUM_DIES)) vif;
  sched_cfg                                               cfg;
  sched_sb                                                sb;
  sched_fe                                                fe;
  sched_mem                                               mem;
  sched_rec                                               rec;
  sched_chan                                              chan     [CFG.NUM_CH];
  longint                                                 cycles;
  bit                                                     rst_done;

  function new(
  virtual idn_sched_if #(
  .NCH(CFG.NUM_CH),
  .ND (NUM_DIES)
  ) v);
    vif = v;
    cfg = new();
    cfg.read_args();
    void'($urandom(cfg.seed));
    sb = new(cfg);
    fe = new(v, sb, cfg);
    mem = new(v, sb, cfg);
    rec = new(v, sb, cfg);
    rec.mem = mem;
    foreach (chan[c]) begin
      chan[c]     = new(v, sb, cfg, c);
      chan[c].mem = mem;
    end
    cycles   = 0;
    rst_done = 0;
  endfunction

  function idn_pkg::idn_ctl_t make_ctl();
    idn_pkg::idn_ctl_t c = '0;
    for (int i = 0; i < idn_pkg::IDN_OPT_NUM; i++)
    c.opt[i] = idn_pkg::idn_opt_reset_value(idn_pkg::idn_opt_e'(i));
    c.opt[idn_pkg::IDN_OPT_SUSPEND]       = '{en: cfg.susp_opc[0], code: 8'h61};
    c.opt[idn_pkg::IDN_OPT_RESUME]        = '{en: cfg.susp_opc[0], code: 8'hD2};
    c.opt[idn_pkg::IDN_OPT_RETRY_FADDR]   = '{en: 1'b1, code: 8'h89};
    c.opt[idn_pkg::IDN_OPT_CACHE_PROG].en = cfg.cache_pg[0];
    c.susp_en                             = cfg.susp[0];
    c.susp_min_run                        = 100;
    c.susp_max                            = 2;
    c.prog_quota                          = 10'(cfg.quota);
    for (int i = 0; i < 16; i++) c.retry_tab[i] = 32'h1000 + i;
    c.retry_default = 32'h0000_0DEF;
    return c;
  endfunction

  task idle_inputs();
    vif.cmd_valid        <= 0;
    vif.op_ready         <= '0;
    vif.op_ev_valid      <= '0;
    vif.rec_ev_ready     <= 0;
    vif.retry_valid      <= 0;
    vif.res_req_ready    <= 0;
    vif.res_rsp_valid    <= 0;
    vif.prog_fetch_ready <= 0;
    vif.prog_ready_valid <= 0;
    vif.prog_ready_err   <= 0;
    vif.abort_valid      <= 0;
    vif.cb_valid         <= 0;
    vif.seq_pend         <= '0;
  endtask

  task do_reset();
    vif.rst_n <= 0;
    idle_inputs();
    repeat (5) @(posedge vif.clk);
    sb.reset();
    fe.reset();
    mem.reset();
    rec.reset();
    foreach (chan[c]) chan[c].reset();
    vif.rst_n <= 1;
    @(posedge vif.clk);
  endtask

  task cycle();
    @(posedge vif.clk);
    cycles++;
    if (cycles > cfg.watchdog) sb.fail("watchdog: cycle limit reached");
    fe.step();
    foreach (chan[c]) chan[c].step();
    // The outcome port first: a fetch follows an outcome by at least a cycle.
    rec.cb_step();
    mem.step();
    rec.step();
  endtask

  function idn_pkg::idn_cmd_t dcmd(idn_pkg::idn_nop_e k, int blk);
    idn_pkg::idn_cmd_t c = '0;
    c.kind = k;
    c.die = 0;
    c.plane_mask = 2'b01;
    c.block = 16'(blk);
    c.t = CFG.T_MAX;
    c.sect_mask = 32'h1;
    return c;
  endfunction

  // Read priority: with programs queued and data ready, a read to the busy die is the next
  // operation of that die (after a suspend when suspend is enabled).
  task prio_phase();
    int p1, p2, p3, r;
    fe.rand_en = 0;
    fe.directed.push_back(dcmd(idn_pkg::IDN_NOP_PROGRAM, 8));
    while (fe.directed.size() != 0) cycle();
    p1 = find_tag(8);
    while (!sb.tags[p1].issued) cycle();
    fe.directed.push_back(dcmd(idn_pkg::IDN_NOP_PROGRAM, 9));
    fe.directed.push_back(dcmd(idn_pkg::IDN_NOP_PROGRAM, 10));
    while (fe.directed.size() != 0) cycle();
    p2 = find_tag(9);
    p3 = find_tag(10);
    while (!(sb.tags[p2].prog_ready && sb.tags[p3].prog_ready)) cycle();
    if (sb.tags[p1].op_done) sb.fail("directed program finished too early for the check");
    fe.directed.push_back(dcmd(idn_pkg::IDN_NOP_READ, 11));
    while (fe.directed.size() != 0) cycle();
    r = find_tag(11);
    while (!sb.tags[r].issued && !sb.tags[r].op_done) begin
      if (sb.tags[p2].issued || sb.tags[p2].op_done || sb.tags[p3].issued || sb.tags[p3].op_done)
        sb.fail("a queued program ran before the read");
      cycle();
    end
    if (cfg.susp && cfg.susp_opc) begin
      if (sb.tags[p1].op_done || sb.n_susp == 0) sb.fail("the read did not suspend the program");
    end else if (!sb.tags[p1].op_done) begin
      sb.fail("the read ran while the program was busy and suspend was off");
    end
    while (sb.busy_count() != 0) cycle();
    fe.rand_en = 1;
  endtask

  function idn_pkg::idn_cmd_t dcmd_at(idn_pkg::idn_nop_e k, int die, int blk, logic [1:0] pm);
    idn_pkg::idn_cmd_t c = dcmd(k, blk);
    int spp = CFG.PAGE_BYTES / CFG.SECTOR_BYTES;
    c.die        = idn_pkg::IDN_DIE_W'(die);
    c.plane_mask = pm;
    c.sect_mask  = '0;
    if (k == idn_pkg::IDN_NOP_READ_STATUS) c.plane_mask = 2'b00;
    if (k == idn_pkg::IDN_NOP_PROGRAM)
      for (int p = 0; p < 2; p++) if (pm[p]) c.sect_mask[p*16+:16] = 16'((1 << spp) - 1);
    if (k == idn_pkg::IDN_NOP_READ) c.sect_mask = 32'h1;
    return c;
  endfunction

  // Directed liveness scenarios (suspend off, slot pool on, program quota of one two-plane
  // page), each of which stopped every die before the reservation and cache rules of the
  // specification's liveness argument:
  //   dl=1: a program of die 0 holds the quota while die 0 is busy with an erase; a two-plane
  //         program of die 1 waits for quota; two reads of die 0 follow. The first read may
  //         carry cache only once the second holds its slots, and the program of die 1 must
  //         not hold the reservation port: everything completes.
  //   dl=2: die 0 busy with an erase; a read, a read status (die-wide) and a program of die 0
  //         follow, then a two-plane program of die 1. The program of die 0 reaches the read
  //         through the read status: it must not reserve before the read can (after the
  //         erase), and everything completes.
  task dl_phase();
    int e0, p1;
    longint t0;
    fe.rand_en = 0;
    fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_ERASE, 0, 20, 2'b11));
    while (fe.directed.size() != 0) cycle();
    e0 = find_tag_at(0, 20);
    while (!sb.tags[e0].issued && !sb.tags[e0].op_done) cycle();
    if (cfg.dl == 1) begin
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_PROGRAM, 0, 21, 2'b11));
      while (fe.directed.size() != 0) cycle();
      p1 = find_tag_at(0, 21);
      while (!sb.tags[p1].prog_ready) cycle();
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_PROGRAM, 1, 21, 2'b11));
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_READ, 0, 22, 2'b01));
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_READ, 0, 23, 2'b01));
      while (fe.directed.size() != 0) cycle();
    end else begin
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_READ, 0, 22, 2'b01));
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_READ_STATUS, 0, 0, 2'b00));
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_PROGRAM, 0, 23, 2'b01));
      fe.directed.push_back(dcmd_at(idn_pkg::IDN_NOP_PROGRAM, 1, 23, 2'b11));
      while (fe.directed.size() != 0) cycle();
      p1 = find_tag_at(0, 23);
      while (!sb.tags[e0].op_done) begin
        if (sb.tags[p1].fetched)
          sb.fail("a program reserved while it reached a read without slots (die-wide)");
        cycle();
      end
    end
    t0 = cycles;
    while (sb.busy_count() != 0) begin
      if (cycles - t0 > 40000) sb.fail("directed liveness scenario did not complete");
      cycle();
    end
    fe.rand_en = 1;
  endtask

  function int find_tag_at(int die, int blk);
    foreach (sb.tags[t])
    if (sb.tags[t].busy && sb.tags[t].cmd.die == die && sb.tags[t].cmd.block == blk) return t;
    sb.fail("directed command not found");
    return 0;
  endfunction

  function int find_tag(int blk);
    foreach (sb.tags[t])
    if (sb.tags[t].busy && sb.tags[t].cmd.die == 0 && sb.tags[t].cmd.block == blk) return t;
    sb.fail("directed command not found");
    return 0;
  endfunction

  task run();
    sb.ctl = make_ctl();
    vif.ctl <= sb.ctl;
    do_reset();
    if (cfg.prio) prio_phase();
    if (cfg.dl != 0) dl_phase();
    if (cfg.rtdir != 0) begin
      sched_rtdir rd = new(this);
      rd.run();
    end
    if (cfg.mw != 0) begin
      sched_mw m = new(this);
      m.run();
    end
    if (cfg.hot != 0) begin
      sched_hot h = new(this);
      h.run();
    end
    if (cfg.rsv != 0) begin
      sched_rsv rv = new(this);
      rv.run();
    end
    if (cfg.cbdir != 0) begin
      sched_cbdir cd = new(this);
      cd.run();
    end
    if (cfg.pgstarve != 0) begin
      sched_pgstarve ps = new(this);
      ps.run();
    end
    if (cfg.erstarve != 0) begin
      sched_erstarve es = new(this);
      es.run();
    end
    while (fe.sent < cfg.ncmd) begin
      cycle();
      if (cfg.rst_mid != 0 && !rst_done && fe.sent >= cfg.rst_mid) begin
        rst_done = 1;
        do_reset();
        fe.sent = cfg.rst_mid;
      end
    end
    fe.enable = 0;
    while (sb.busy_count() != 0 || !fe.credits_full() || rec.rq.size() != 0 ||
           rec.cbq.size() != 0 || mem.sfree_due.size() != 0)
      cycle();
    repeat (50) cycle();
    check_end();
    mem.check_end();
    $display("sched: %0d cmds, %0d merged reads, %0d merged programs, %0d cache ops,", sb.n_accept,
             sb.n_merged_rd, sb.n_merged_pg, sb.n_cache);
    $display("sched: %0d suspends, %0d resumes, %0d retry reads, %0d timeouts, %0d reissues,",
             sb.n_susp, sb.n_resume, sb.n_retry_rd, sb.n_tmo, sb.n_reissue);
    $display("sched: %0d CUTs, %0d aborts, %0d failed fetches, %0d releases, %0d cycles", sb.n_cut,
             sb.n_abort, mem.n_ferr, mem.n_rel, cycles);
    $display("sched: longest wait to first issue: program %0d cycles (tag %0d, %0d %s",
             sb.max_wait[0], sb.max_wait_tag[0], sb.max_wait_pg[0],
             $sformatf("program reservations meanwhile), read %0d cycles (tag %0d, %0d)",
                       sb.max_wait[1], sb.max_wait_tag[1], sb.max_wait_pg[1]));
    $display("sched: %0d reads ended by a channel reset after their data output", sb.n_land_cut);
    if (cfg.pool)
      $display(
          "sched: %0d retry attempts ended by a set features timeout before the re-read, %0d %s",
          mem.n_rel_att,
          mem.n_rel_att_rel,
          "of their chains released"
      );
    if (cfg.cb_on()) begin
      $display("sched: %0d copybacks, %0d outcomes (%0d ok), %0d programs, %0d discards,", sb.n_cb,
               sb.n_cb_out, sb.n_cb_ok, sb.n_cb_prog, sb.n_cb_disc);
      $display("sched: %0d cut before the grant, %0d read reissues, %0d re-reads (%0d %s",
               sb.n_cb_qcut, sb.n_cb_reiss, sb.n_cb_rt, sb.n_cb_rt_reiss,
               $sformatf("reissued), %0d read timeouts, %0d programs cut by a reset,",
                         sb.n_cb_rdtmo, sb.n_cb_pcut));
      $display("sched: %0d programs of aborted copybacks, %0d reads ended by a reset; %s",
               sb.n_cb_ab_prog, sb.n_cb_land_cut, $sformatf("CB_BOUND %0d", CB_BOUND));
    end
    $display("IDN-TEST PASS %s", cfg.name);
    $finish;
  endtask

  function void check_end();
    if (sb.busy_count() != 0) sb.fail("commands left unfinished");
    if (!fe.credits_full()) sb.fail("credits not all returned");
    if (sb.n_ev_out != sb.n_ev_in + sb.n_cut - cut_before_reset())
      sb.fail($sformatf(
              "events: %0d from channels, %0d CUT, %0d forwarded", sb.n_ev_in, sb.n_cut, sb.n_ev_out
              ));
    if (cfg.pair_pct != 0 && sb.n_merged_rd + sb.n_merged_pg == 0)
      sb.fail("no two-plane merge happened");
    if (cfg.susp && cfg.susp_opc && sb.n_susp == 0) sb.fail("no suspend happened");
    if (cfg.retry_pct != 0 && sb.n_retry_rd == 0) sb.fail("no retry read happened");
    if (cfg.ferr_pct != 0 && mem.n_ferr == 0) sb.fail("no program fetch failed");
    if (cfg.tmo_pct != 0 && (sb.n_tmo == 0 || sb.n_rst_done == 0)) sb.fail("no timeout happened");
    // A SUSPEND that reaches the die after its program ended is dropped (the sequencer does
    // the same) and needs no RESUME.
    if (sb.n_resume != sb.n_susp - susp_dropped() && cfg.tmo_pct == 0)
      sb.fail($sformatf(
              "suspends and resumes differ: %0d suspends (%0d dropped), %0d resumes",
              sb.n_susp,
              susp_dropped(),
              sb.n_resume
              ));
    if (cfg.land_tmo != 0 && (land_tmo_count() == 0 || sb.n_land_cut == 0))
      sb.fail("no read ended by a channel reset after its data output ran");
    foreach (sb.level[d]) if (sb.level[d] != -1) sb.fail("a die was left at a retry read level");
    if (cfg.cb_on()) check_cb_end();
  endfunction

  // Copybacks: one outcome per copyback whose read entry was not cut while queued, and the
  // features of the test's knobs exercised.
  function void check_cb_end();
    if (sb.n_cb == 0) sb.fail("no copyback was sent");
    if (sb.n_cb_out != sb.n_cb - sb.n_cb_qcut)
      sb.fail($sformatf(
              "copyback outcomes: %0d for %0d copybacks (%0d cut before the grant)",
              sb.n_cb_out,
              sb.n_cb,
              sb.n_cb_qcut
              ));
    if (sb.n_cb_prog == 0) sb.fail("no copyback program was issued");
    if (cfg.cb_fail != 0 && sb.n_cb_disc == 0) sb.fail("no copyback was discarded");
    if (cfg.cb_rt_pct != 0 && sb.n_cb_rt == 0) sb.fail("no copyback re-read happened");
    if (cfg.cb_pct == 100 && cfg.tmo_pct != 0 && sb.n_cb_rt_reiss == 0)
      sb.fail("no copyback re-read was issued again after a channel reset");
    if (cfg.cb_pct != 0 && cfg.cb_pct < 100 && cfg.tmo_pct != 0 &&
        (sb.n_cb_reiss + sb.n_cb_rt_reiss == 0 || sb.n_cb_rdtmo == 0 || sb.n_cb_pcut == 0))
      sb.fail("copyback reset cases not all reached (read reissue, read timeout, program cut)");
    if (cfg.cb_pct != 0 && cfg.land_tmo != 0 && sb.n_cb_land_cut == 0)
      sb.fail("no copyback read ended by a channel reset after its data output");
  endfunction

  function int susp_dropped();
    int n = 0;
    foreach (chan[c]) n += chan[c].n_susp_dropped;
    return n;
  endfunction

  function int land_tmo_count();
    int n = 0;
    foreach (chan[c]) n += chan[c].n_land_tmo;
    return n;
  endfunction

  // CUT events are counted from the start of the test, channel events from the last reset.
  function int cut_before_reset();
    return 0;
  endfunction
endclass

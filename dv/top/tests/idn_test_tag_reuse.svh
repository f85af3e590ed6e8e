// idn_test_tag_reuse: a tag reused in the first cycle its completion is visible (recovery
// engine chapter, Completion order and Abort order; DMA chapter, Stop state and release).
// The AXI memory model answers at its minimum latency (zero host cycles, no back-pressure)
// and the firmware polls the completion rings every host cycle; a command armed for a tag
// (idn_fw arm_repost) is submitted on that tag as soon as the tag's completion is reaped.
// (a) Retry, die 0, three rounds: a read of two sectors (sector 3 with t+1 errors that no
//     level the test uses clears) with one attempt allowed, and an erase of another block of
//     the die submitted once the read is on the die, so the die is busy when the retry
//     request arrives; once the first failed result is seen the retry feature address is
//     disabled: the scheduler issues no set features of its own for the attempt (the
//     sequencer's retry-read prefix still writes the attempt's level), the re-read fails and
//     the done request has no restore. The read completes UNCORR with one retry, and a read
//     of a clean page of the same die is reposted on its tag at once (OK, data checked).
//     The address is enabled again before the next round. Checked per round: no
//     RETRY_DEFAULT written for the read before its completion (the done request had no
//     restore); at least one round must be such a round.
// (b) Abort: an abort of an idle tag followed at once by a program on that tag (die 1),
//     then by a read on that tag of the page just programmed, both OK with their data; and
//     an abort of a read queued behind a long erase of its block (die 2), ABORTED with its
//     buffer untouched, its tag reposted at once with a read of a programmed page of die 3
//     (OK, data checked).
// Every completion is checked by the scoreboard against the reference model; no slot leak.
class idn_test_tag_reuse extends idn_test_base;
  localparam logic [7:0] FADDR = 8'h89;
  localparam logic [31:0] DEFLT = 32'h00C3_0000;
  localparam logic [31:0] SMASK = 32'h0000_000C;  // sectors 2 and 3 of plane 0
  localparam int unsigned BLK = 90;
  localparam int unsigned ROUNDS = 3;
  localparam logic [7:0] OP_READ2 = 8'h30;
  int unsigned t;
  int unsigned next_pg[int];

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.lat_min   = 0;
    env.cfg.lat_max   = 0;
    env.cfg.fixed_lat = 0;
    env.cfg.backpressure(100);
    env.set_watchdog(2_000_000);
  endfunction

  function logic [31:0] lvl(int unsigned e);
    return env.regs.get(idn_reg_model::RETRY0 + 16'(4 * (e % 16)));
  endfunction

  task faddr_en(bit en);
    env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RETRY_FADDR), {23'd0, en, FADDR});
  endtask

  task setup();
    faddr_en(1);
    for (int i = 0; i < 16; i++)
      env.regs.write(idn_reg_model::RETRY0 + 16'(4 * i), 32'h5A00_0000 + 32'(i * 32'h0001_0203));
    env.regs.write(idn_reg_model::RETRY_DEFAULT, DEFLT);
    env.sync_ctl();
    foreach (env.refm.die[d]) env.refm.die[d].feat[int'(FADDR)] = DEFLT;
  endtask

  static function bit is_unc(idn_sres_e r);
    return r inside {IDN_SR_UNC_DEG, IDN_SR_UNC_ROOTS, IDN_SR_UNC_CRC, IDN_SR_UNC_ATAG};
  endfunction

  // A programmed page of block BLK of die d (pages in order).
  task page(int unsigned d, output int unsigned pg);
    idn_cmd p;
    if (!next_pg.exists(d)) next_pg[d] = 0;
    pg = next_pg[d]++;
    p  = mk(IDN_OPC_PROGRAM, d, 2'b01, BLK, pg, '0, t);
    do_cmd(p, 0);
  endtask

  // Wait for an uncorrectable result of sector 3 of the command after cycle from.
  task wait_fail(idn_cmd c, longint from);
    longint lim = env.evif.ccyc + 200_000;
    bit seen = 0;
    while (!seen) begin
      @(negedge env.evif.clk_core);
      foreach (idn_unit_probe::sres[i]) begin
        idn_unit_probe::sres_t s = idn_unit_probe::sres[i];
        if (s.tag == c.tag && s.cyc > from && s.sect == 3 && is_unc(s.res)) seen = 1;
      end
      if (env.evif.ccyc > lim) begin
        idn_env_log::err("test", $sformatf("%s: no failed result of sector 3", c.str()));
        env.finish();
      end
    end
  endtask

  // Wait for command op on die d after cycle from (command log).
  task wait_op(int unsigned d, logic [7:0] op, longint from);
    idn_nand_pkg::idn_nand_die x = env.refm.die[d];
    longint lim = env.evif.ccyc + 100_000;
    bit seen = 0;
    while (!seen) begin
      @(negedge env.evif.clk_core);
      foreach (x.cmd_log[j]) if (x.cmd_log[j].cyc > from && x.cmd_log[j].op == op) seen = 1;
      if (env.evif.ccyc > lim) begin
        idn_env_log::err("test", $sformatf("die %0d: no command %02h", d, op));
        env.finish();
      end
    end
  endtask

  // RETRY_DEFAULT writes (restores) to die d between two cycles.
  function int unsigned n_restores(int unsigned d, longint from, longint to);
    idn_nand_pkg::idn_nand_die x = env.refm.die[d];
    int unsigned n = 0;
    foreach (x.feat_log[j])
    if (x.feat_log[j].cyc >= from && x.feat_log[j].cyc <= to && x.feat_log[j].addr == FADDR &&
        x.feat_log[j].val == DEFLT)
      n++;
    return n;
  endfunction

  // Take tag out of the firmware's free list (it must be free).
  function void take_tag(int unsigned tag);
    foreach (env.fw.tag_free[i])
    if (env.fw.tag_free[i] == tag) begin
      env.fw.tag_free.delete(i);
      return;
    end
    idn_env_log::err("test", $sformatf("tag %0d is not free", tag));
  endfunction

  task chk_free(string when);
    env.wait_core(500);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err("test", $sformatf(
                       "%s: %0d of %0d buffer slots free", when, env.evif.buf_free, CFG.BUF_SECTORS
                       ));
  endtask

  task part_retry();
    int unsigned n_norst = 0;
    for (int unsigned i = 0; i < ROUNDS; i++) begin
      idn_cmd r, q, e;
      int unsigned pf, pc;
      longint dis;
      page(0, pf);
      page(0, pc);
      env.refm.inject_errors(0, 0, BLK, pf, 2, t / 2, t);
      env.refm.inject_errors(0, 0, BLK, pf, 3, t + 1, t, 0, 1, lvl(15));
      r = mk(IDN_OPC_READ, 0, 2'b01, BLK, pf, SMASK, t);
      r.retry_ctl = 8'h81;
      r.retry_first = 8'd2;
      q = mk(IDN_OPC_READ, 0, 2'b01, BLK, pc, '0, t);
      e = mk(IDN_OPC_ERASE, 0, 2'b01, BLK + 1 + i, 0);
      env.fw.submit(r, 0);
      env.fw.arm_repost(r.tag, q, 1);
      // The erase once the read is on the die: it runs after the read's data output, while
      // the read's results are decoded, so the die is busy when the retry request comes.
      wait_op(0, OP_READ2, r.submit_cyc);
      env.fw.submit(e, 2);
      wait_fail(r, r.submit_cyc);
      dis = env.evif.ccyc;
      faddr_en(0);
      wait_done(r);
      wait_done(q);
      faddr_en(1);
      wait_done(e);
      if (q.tag != r.tag) idn_env_log::err("test", "the reposted read did not reuse the tag");
      idn_env_log::info("test", $sformatf(
                        "round %0d: read completed at %0d (status %0d, retries %0d), %s %0d, %s",
                        i,
                        r.cpl_cyc,
                        r.cpl[1],
                        r.cpl[3],
                        "repost submitted at",
                        q.submit_cyc,
                        (n_restores(
                            0, r.submit_cyc, r.cpl_cyc
                        ) == 0) ? "no restore" : "restore"
                        ));
      begin
        idn_nand_pkg::idn_nand_die x = env.refm.die[0];
        string l = "";
        foreach (x.feat_log[j])
        if (x.feat_log[j].cyc >= r.submit_cyc && x.feat_log[j].cyc <= r.cpl_cyc)
          l = {
            l, $sformatf(" %02h=%08h@%0d", x.feat_log[j].addr, x.feat_log[j].val, x.feat_log[j].cyc)
          };
        idn_env_log::info("test", $sformatf(
                          "round %0d: read submitted %0d, erase submitted %0d, %s %0d%s",
                          i,
                          r.submit_cyc,
                          e.submit_cyc,
                          "failed result and disable at",
                          dis,
                          (l == "") ? "" : {", features:", l}
                          ));
      end
      if (n_restores(0, r.submit_cyc, r.cpl_cyc) == 0) n_norst++;
      chk_free($sformatf("after retry round %0d", i));
    end
    if (n_norst == 0)
      idn_env_log::err("test", "no round ended with a done request without restore");
  endtask

  task part_abort();
    idn_cmd p, rb, e, ra[3], q;
    int unsigned tag, pg, pq;
    // Abort of an idle tag, then a program on it at once, then a read of that page.
    tag = env.fw.tag_free[0];
    take_tag(tag);
    env.fw.abort(tag);
    if (!next_pg.exists(1)) next_pg[1] = 0;
    pg = next_pg[1]++;
    p  = mk(IDN_OPC_PROGRAM, 1, 2'b01, BLK, pg, '0, t);
    env.fw.submit(p, 0, tag);
    wait_done(p);
    take_tag(tag);
    env.fw.abort(tag);
    rb = mk(IDN_OPC_READ, 1, 2'b01, BLK, pg, '0, t);
    env.fw.submit(rb, 1, tag);
    wait_done(rb);
    chk_free("after the aborts of an idle tag");
    // Abort of a queued read; its tag reposted at once.
    page(3, pq);
    env.set_die_times(4000, 12000, 80000);
    e = mk(IDN_OPC_ERASE, 2, 2'b01, BLK + 8, 0);
    env.fw.submit(e, 0);
    foreach (ra[i]) begin
      ra[i] = mk(IDN_OPC_READ, 2, 2'b01, BLK + 8, i, '0, t);
      env.fw.submit(ra[i], 0);
    end
    q = mk(IDN_OPC_READ, 3, 2'b01, BLK, pq, '0, t);
    env.fw.arm_repost(ra[1].tag, q, 3);
    env.wait_core(3000);
    ra[1].exp_status  = IDN_ST_ABORTED;
    ra[1].chk_result  = 0;
    ra[1].chk_cbits   = 0;
    ra[1].chk_retries = 0;
    foreach (ra[1].exp_buf[j]) ra[1].exp_buf[j] = ra[1].fill;
    env.fw.abort(ra[1].tag);
    wait_done(ra[1]);
    wait_done(q);
    if (q.tag != ra[1].tag) idn_env_log::err("test", "the reposted read did not reuse the tag");
    foreach (ra[i]) wait_done(ra[i]);
    wait_done(e);
    chk_free("at the end");
  endtask

  task body();
    // Polling every host cycle from here on (the rings are set up): the reaper leaves its
    // interrupt wait after one quiet cycle and polls from then on.
    env.cfg.poll_slow = 1;
    env.cfg.poll_int = 1;
    env.cfg.use_irq = 0;
    t = CFG.T_MIN + 1;
    fast_nand();
    setup();
    part_retry();
    part_abort();
  endtask
endclass

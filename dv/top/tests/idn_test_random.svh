// idn_test_random: random mixed traffic on a fixed seed across all dies: programs of one
// or two planes at random t, reads of random sector subsets with random bit errors (up to
// t, sometimes t+1), reads of erased pages, erases, small commands and invalid
// descriptors, on all four rings, with random AXI latency, out-of-order and interleaved
// responses and back-pressure on every channel, and batched doorbells. Commands touching
// one block go through one ring, so the model's submission order is the fetch order.
// Fault injection (all off by default, per mille of the commands concerned):
// +sfail_pm: program or erase whose die reports FAIL on random planes, injected only when no
// other program (erase) of the die is outstanding (at least one per run: see want_sfail):
// PROG_FAIL / ERASE_FAIL with the plane mask; the page is never read, the block is erased
// again before reuse.
// +tmo_pm: a read, program or erase whose die operation hangs (one at a time, on a die with
// nothing outstanding, no other command to that die until it completes): TIMEOUT and a
// channel reset; programs and erases of that channel not finished before the reset may
// complete RESET_ABORT if issued to the channel (unit probe), its reads complete normally.
// +abort_pm: abort by tag after a random delay: ABORTED or the real status; an aborted read
// writes no host data after its completion; a read that still completes normally has its
// buffer checked. Pages and blocks whose program or erase did not complete OK are not read
// and are erased again before reuse. At the end all buffer slots are free (free-count probe).
// +tmo_multi: die timeouts on different channels may be open at once (one per channel);
// while only one is open the next command that can take a hang on another channel takes it,
// until two were open together (checked at the end).
// +abort_fault: commands that carry an injected fault are aborted too (one in two, after a
// random delay): a read with t+1 bit errors in one sector that the read at retry entry 3
// clears (read retry enabled, three attempts from entry 2: OK after a retry, or ABORTED), a
// program or erase with a status failure (its failure status or ABORTED) and a timed-out
// read (TIMEOUT or ABORTED); an injection that an aborted command did not consume (the die
// never saw it) is withdrawn from the die model. At least one of each kind per run (the
// first status failure is always aborted; without a retry read by the middle of the run,
// the next read that can take one does; after the last command, without an aborted retry
// read, a program and a retry read posted for it on an idle die, aborted once its retry
// began, and without an aborted timed-out read, a read posted for it on an idle die, hung
// and aborted while its die is busy).
// Plusargs: +ncmd=<n> (default 160), +bp=<ready percent> (default 70).
class idn_test_random extends idn_test_base;
  localparam int unsigned BLKS = 3;  // blocks used per die
  localparam int unsigned PAGES = 4;  // pages programmed per block before it is erased
  localparam logic [7:0] RETRY_FADDR = 8'h89;  // +abort_fault: read-retry feature address
  typedef struct {
    logic [1:0]  planes;
    int unsigned t;
    idn_cmd      prog;
    int unsigned reads_out;
    bit          unc;        // its program may not complete OK: not read until it completed
  } pinfo_t;
  // A command whose outcome is resolved by the test once it completed.
  typedef struct {
    idn_cmd      c;
    int unsigned bi;
    bit          late_chk;  // a read whose buffer is checked if it did not complete ABORTED
    bit          fail;      // status failure injected
  } watch_t;

  pinfo_t pages[int][int][int];  // die, block, page
  int unsigned next_page[int][int];
  bit blk_unc[int][int];  // an erase of the block may not complete OK
  idn_cmd reads[$];
  idn_cmd outs[$];  // every submitted command not yet completed
  watch_t watch[$];
  bit saved_chk[int][];  // by command id
  int unsigned sfail_pm, tmo_pm, abort_pm;
  // The open die timeout of a channel: its command, and the core cycle until
  // which the channel reset may still cut operations of that channel.
  // Per channel (several with +tmo_multi).
  idn_cmd hung[int];
  longint win_end[int];
  int unsigned n_sfail, n_tmo, n_abort, n_aborted, n_cut;
  bit tmo_multi, abort_fault;
  int unsigned max_open;  // die timeouts open at once, most seen
  int unsigned n_abf[3];  // faulted commands aborted: retry read, status failure, timeout
  int unsigned n_aim;  // reads of a programmed page while the retry read's aim was pending
  idn_cmd abf[$];  // faulted commands aborted, not yet completed
  logic [31:0] retry_level;  // level of retry entry 3, which clears the retry-read errors

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int unsigned bp;
    if (!$value$plusargs("bp=%d", bp)) bp = 70;
    env.cfg.backpressure(bp);
    env.cfg.lat_max = 60;
    env.cfg.ooo = 1;
    env.cfg.interleave = 1;
    env.cfg.coal_count = 4;
    env.cfg.coal_timeout = 400;
    env.cfg.poll_slow = 5000;  // completions without the interrupt flag
    env.cfg.weight = '{1, 2, 3, 4};
    env.set_watchdog(4_000_000);
  endfunction

  function int unsigned rnd_t();
    case ($urandom_range(
        3, 0
    ))
      0: return CFG.T_MIN;
      1: return CFG.T_MAX;
      default: return $urandom_range(CFG.T_MAX, CFG.T_MIN);
    endcase
  endfunction

  function logic [31:0] rnd_mask(logic [1:0] planes);
    logic [31:0] m;
    do m = $urandom() & full_mask(planes); while (m == 0);
    return m;
  endfunction

  // Fault draws consume no value of the stimulus sequence when their rate is zero.
  function bit draw(int unsigned pm);
    if (pm == 0) return 0;
    return $urandom_range(999, 0) < pm;
  endfunction

  // A status failure is drawn per program or erase; whether a drawn one can be injected
  // depends on what the die still has outstanding, which follows the block's timing. So
  // that every run with +sfail_pm injects at least one, a run without one by the middle of
  // its commands injects at the next program or erase that can take it.
  function bit want_sfail(int unsigned n, int unsigned ncmd);
    if (sfail_pm != 0 && n_sfail == 0 && n >= ncmd / 2) return 1;
    return draw(sfail_pm);
  endfunction

  // Adds a status the command may complete with (keeps the predicted one).
  function void allow(idn_cmd c, idn_status_e st);
    if (!c.any_status) begin
      c.any_status = 1;
      c.alt_status = '{c.exp_status};
    end
    foreach (c.alt_status[i]) if (c.alt_status[i] == st) return;
    c.alt_status.push_back(st);
  endfunction

  function bit on_ch(idn_cmd c, int unsigned d);
    return c.die / DPC == d / DPC;
  endfunction

  function bit die_busy(int unsigned d, bit pg, bit er);
    foreach (outs[i]) begin
      if (outs[i].die != d) continue;
      if (!pg && !er) return 1;
      if (pg && outs[i].is_pg()) return 1;
      if (er && outs[i].opc == IDN_OPC_ERASE) return 1;
    end
    return 0;
  endfunction

  function bit fail_on_ch(int unsigned d);
    foreach (watch[i]) if (watch[i].fail && on_ch(watch[i].c, d)) return 1;
    return 0;
  endfunction

  function bit fail_on_die(int unsigned d);
    foreach (watch[i]) if (watch[i].fail && watch[i].c.die == d) return 1;
    return 0;
  endfunction

  function bit win_open(int unsigned d);
    int unsigned ch = d / DPC;
    if (!hung.exists(ch)) return 0;
    return !hung[ch].done || win_end[ch] < 0 || env.evif.ccyc < win_end[ch];
  endfunction

  function bit ch_closed(int unsigned ch);
    if (!hung.exists(ch)) return 1;
    return hung[ch].done && win_end[ch] >= 0 && env.evif.ccyc >= win_end[ch];
  endfunction

  function int unsigned n_open();
    int unsigned n = 0;
    foreach (hung[ch]) if (!hung[ch].done) n++;
    return n;
  endfunction

  // One die timeout at a time: the previous one completed and its channel reset is over.
  // +tmo_multi: one at a time per channel.
  function bit can_hang(int unsigned d);
    if (tmo_multi) return ch_closed(d / DPC);
    foreach (hung[ch]) if (!ch_closed(ch)) return 0;
    return 1;
  endfunction

  // +tmo_multi: a second timeout while one is open, until two were open together.
  function bit want_multi();
    return tmo_multi && max_open < 2 && n_open() == 1;
  endfunction

  // An injection that an aborted command did not consume is withdrawn.
  function void disarm(idn_cmd c);
    idn_nand_pkg::idn_nand_die dm = env.refm.die[c.die];
    if (c.is_rd()) dm.hang_read = 0;
    if (c.is_pg()) begin
      dm.hang_prog = 0;
      dm.fail_prog = '{0, 0};
    end
    if (c.opc == IDN_OPC_ERASE) begin
      dm.hang_erase = 0;
      dm.fail_erase = '{0, 0};
    end
  endfunction

  function void add_watch(idn_cmd c, int unsigned bi, bit late, bit fail);
    watch_t w;
    foreach (watch[i]) if (watch[i].c == c) return;
    w.c = c;
    w.bi = bi;
    w.late_chk = late;
    w.fail = fail;
    watch.push_back(w);
  endfunction

  // A program or erase that may be cut: its page (block) is not read until it completed.
  function void uncertain(idn_cmd c, int unsigned bi);
    if (c.is_pg() && pages[c.die][bi].exists(c.page) && pages[c.die][bi][c.page].prog == c)
      pages[c.die][bi][c.page].unc = 1;
    if (c.opc == IDN_OPC_ERASE) blk_unc[c.die][bi] = 1;
    add_watch(c, bi, 0, 0);
  endfunction

  // A read whose page content became uncertain after it was predicted: nothing to check.
  function void relax(idn_cmd c);
    allow(c, IDN_ST_OK);
    allow(c, IDN_ST_UNCORR);
    c.chk_result  = 0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
    if (saved_chk.exists(c.id)) saved_chk.delete(c.id);
  endfunction

  // The sectors of a program that did not complete OK hold no known data.
  function void forget(idn_cmd c);
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      if (!c.sect_mask[b]) continue;
      r = env.refm.pg(c.die, b / IDN_SPP_MAX, c.block, c.page);
      r.st[b%IDN_SPP_MAX] = idn_ref_page::PG_UNKNOWN;
    end
  endfunction

  // A channel reset cuts only operations issued to the channel (offered or taken, unit
  // probe): one still queued in the scheduler completes normally. A one-tag operation's
  // second tag field may match tag 0 of another command, which only makes this check weaker.
  function bit was_issued(idn_cmd c);
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (!(e.what inside {0, 3}) || e.ch != c.die / DPC || e.ldie != c.die % DPC) continue;
      if (e.cyc >= c.submit_cyc && (e.tag0 == c.tag || e.tag1 == c.tag)) return 1;
    end
    return 0;
  endfunction

  // Bookkeeping of completed commands.
  function void reap();
    // The channel reset of a timeout is over some time after its completion was seen.
    foreach (hung[ch]) if (hung[ch].done && win_end[ch] < 0) win_end[ch] = env.evif.ccyc + 5000;
    for (int i = abf.size() - 1; i >= 0; i--) begin
      if (!abf[i].done) continue;
      if (idn_status_e'(abf[i].cpl[1]) == IDN_ST_ABORTED) disarm(abf[i]);
      abf.delete(i);
    end
    for (int i = reads.size() - 1; i >= 0; i--) begin
      int unsigned rd = reads[i].die, rb = reads[i].block - 16, rp = reads[i].page;
      if (!reads[i].done) continue;
      // The page's entry may be gone: its block's erase did not complete OK.
      if (pages[rd][rb].exists(rp) && pages[rd][rb][rp].reads_out != 0)
        pages[rd][rb][rp].reads_out--;
      reads.delete(i);
    end
    for (int i = outs.size() - 1; i >= 0; i--) if (outs[i].done) outs.delete(i);
    for (int i = watch.size() - 1; i >= 0; i--) begin
      idn_cmd c = watch[i].c;
      int unsigned bi = watch[i].bi;
      idn_status_e st;
      if (!c.done) continue;
      st = idn_status_e'(c.cpl[1]);
      if (st == IDN_ST_ABORTED) n_aborted++;
      if (st == IDN_ST_RESET_ABORT) begin
        n_cut++;
        if (!was_issued(c))
          idn_env_log::err("test", $sformatf(
                           "%s: RESET_ABORT, but it was never issued to its channel", c.str()));
      end
      if (c.is_pg() && pages[c.die][bi].exists(c.page) && pages[c.die][bi][c.page].prog == c) begin
        // Not OK: the page stays excluded from reads until its block is erased.
        if (st == IDN_ST_OK) pages[c.die][bi][c.page].unc = 0;
        else forget(c);
      end
      if (c.opc == IDN_OPC_ERASE) begin
        blk_unc[c.die][bi] = 0;
        if (st != IDN_ST_OK) begin
          // Erased again before any program of the block.
          next_page[c.die][bi] = PAGES;
          for (int q = 0; q < PAGES; q++) pages[c.die][bi].delete(q);
          for (int q = 0; q < PAGES; q++)
          for (int p = 0; p < 2; p++)
          env.refm.pg(c.die, p, c.block, q).set_all(idn_ref_page::PG_UNKNOWN);
        end
      end
      if (watch[i].late_chk && saved_chk.exists(c.id)) begin
        if (st != IDN_ST_ABORTED) begin
          c.exp_chk = saved_chk[c.id];
          env.sb.check_buf(c);
        end
        saved_chk.delete(c.id);
      end
      watch.delete(i);
    end
  endfunction

  // Opens a die timeout window on the channel of c's die: what is outstanding there may be
  // cut by the channel reset.
  function void open_window(idn_cmd c);
    hung[c.die/DPC] = c;
    win_end[c.die/DPC] = -1;
    foreach (outs[i]) begin
      idn_cmd o = outs[i];
      if (o == c || !on_ch(o, c.die)) continue;
      if (o.is_pg() || o.opc == IDN_OPC_ERASE) begin
        allow(o, IDN_ST_RESET_ABORT);
        uncertain(o, o.block - 16);
      end
    end
    // Reads predicted before the content of their page became uncertain.
    foreach (outs[i]) begin
      idn_cmd o = outs[i];
      if (!o.is_rd() || !on_ch(o, c.die)) continue;
      foreach (outs[j])
      if ((outs[j].is_pg() && outs[j].block == o.block && outs[j].page == o.page ||
           outs[j].opc == IDN_OPC_ERASE && outs[j].block == o.block) && outs[j].die == o.die)
        relax(o);
    end
  endfunction

  task hang(idn_cmd c, int unsigned ring, bit bell, int unsigned bi);
    idn_nand_pkg::idn_nand_die dm = env.refm.die[c.die];
    longint t0 = env.evif.ccyc;
    // The hung operation is the only one of its die: nothing else can take the hang.
    while (die_busy(
        c.die, 0, 0
    )) begin
      env.wait_core(200);
      reap();
      if (env.evif.ccyc - t0 > 1_000_000) begin
        idn_env_log::err("test", $sformatf("die %0d never idle for a timeout", c.die));
        return;
      end
    end
    n_tmo++;
    if (c.is_rd()) dm.hang_read = 1;
    else if (c.is_pg()) dm.hang_prog = 1;
    else dm.hang_erase = 1;
    open_window(c);
    env.fw.submit(c, ring, -1, bell);
    outs.push_back(c);
    c.exp_status  = IDN_ST_TIMEOUT;
    c.any_status  = 0;
    c.chk_result  = 0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
    if (c.is_pg() || c.opc == IDN_OPC_ERASE) uncertain(c, bi);
    idn_env_log::info("test", $sformatf("die timeout injected: %s", c.str()));
  endtask

  task wait_page(int unsigned d, int unsigned bi, int unsigned pg);
    longint t0 = env.evif.ccyc;
    while (!(pages[d][bi][pg].prog.done && pages[d][bi][pg].reads_out == 0) &&
           env.evif.ccyc - t0 < 400_000) begin
      env.wait_core(200);
      reap();
    end
  endtask

  task abort_later(idn_cmd c, int unsigned dly);
    fork
      begin
        env.wait_core(dly);
        if (!c.done) env.fw.abort(c.tag);
      end
    join_none
  endtask

  // +abort_fault: a read of a programmed page after the middle of the run while no retry
  // read was taken yet, and what became of it (printed only; no value drawn).
  function void aim_note(int unsigned n, int unsigned d, int unsigned bi, int unsigned pg,
                         longint waited, string what);
    n_aim++;
    idn_env_log::info("test", $sformatf(
                      "+abort_fault retry aim, command %0d: read of die %0d block %0d page %0d %s",
                      n,
                      d,
                      16 + bi,
                      pg,
                      $sformatf(
                          "(waited %0d cycles for the page): %s", waited, what
                      )
                      ));
  endfunction

  // +abort_fault, a run whose commands took no read that needs a retry: one is posted for it
  // after the last command, before the posted timed-out read. On the first die in die order
  // whose channel has no die timeout or channel reset open and no status failure
  // outstanding, once nothing is outstanding on the die: page 0 of block 16 + BLKS (a block
  // the random commands never touch; its ring by the same rule) is programmed on plane 0 at
  // T_MAX and must complete OK; sector 0 then gets t+1 errors that the level of retry entry 3
  // clears and is read with retry (three attempts from entry 2). The abort is sent as soon
  // as the die model logs the retry's first set features (the first attempt failed and the
  // sequence runs): OK (its host data checked) or ABORTED, as for every aborted retry read;
  // a read that completed before the abort, or a retry that never started, is an error. It
  // draws its error positions only after the last command, and runs only in a run that would
  // otherwise fail the check, so no other run's trajectory changes.
  task post_retry_read();
    idn_nand_pkg::idn_nand_die dm;
    idn_cmd p, c;
    longint t0 = env.evif.ccyc;
    longint t_set = -1, t_abort;
    logic [31:0] def_level = env.regs.get(idn_reg_model::RETRY_DEFAULT);
    int unsigned bi = BLKS;  // the block index past the random ones
    int unsigned t = CFG.T_MAX;
    int d = -1;
    while (d < 0) begin
      reap();
      for (int i = 0; i < NUM_DIES && d < 0; i++)
      if (can_hang(i) && !fail_on_ch(i) && !die_busy(i, 0, 0)) d = i;
      if (d >= 0) break;
      if (env.evif.ccyc - t0 > 1_000_000) begin
        idn_env_log::err("test", "+abort_fault: no die could take the posted retry read");
        return;
      end
      env.wait_core(200);
    end
    dm = env.refm.die[d];
    p  = mk(IDN_OPC_PROGRAM, d, 2'b01, 16 + bi, 0, '0, t);
    outs.push_back(p);
    do_cmd(p, (d + bi) % 4);
    reap();
    if (idn_status_e'(p.cpl[1]) != IDN_ST_OK) begin
      idn_env_log::err("test", $sformatf(
                       "%s: the posted retry read's program did not complete OK", p.str()));
      return;
    end
    env.refm.inject_errors(d, 0, 16 + bi, 0, 0, t + 1, t, 0, 1, retry_level);
    c = mk(IDN_OPC_READ, d, 2'b01, 16 + bi, 0, 32'h1, t);
    c.flags[IDN_FLAG_IRQ] = 1;
    c.retry_ctl = 8'h83;
    c.retry_first = 8'h02;
    env.fw.submit(c, (d + bi) % 4);
    outs.push_back(c);
    n_abort++;
    allow(c, IDN_ST_ABORTED);
    c.chk_result = 0;
    c.chk_cbits = 0;
    c.chk_retries = 0;
    saved_chk[c.id] = c.exp_chk;
    foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
    add_watch(c, bi, 1, 0);
    t0 = env.evif.ccyc;
    while (t_set < 0 && !c.done) begin
      foreach (dm.feat_log[j])
      if (dm.feat_log[j].cyc >= c.submit_cyc && dm.feat_log[j].addr == RETRY_FADDR &&
          dm.feat_log[j].val != def_level)
        t_set = dm.feat_log[j].cyc;
      if (t_set >= 0) break;
      if (env.evif.ccyc - t0 > 1_000_000) begin
        idn_env_log::err("test", $sformatf("%s: posted retry read never began a retry", c.str()));
        return;
      end
      env.wait_core(10);
    end
    if (c.done) begin
      idn_env_log::err("test", $sformatf(
                       "%s: posted retry read completed before its retry began (%s)",
                       c.str(),
                       idn_status_e'(c.cpl[1])
                       ));
      return;
    end
    t_abort = env.evif.ccyc;
    env.fw.abort(c.tag);
    n_abf[0]++;
    wait_done(c);
    reap();
    idn_env_log::info("test", $sformatf(
                      "posted retry read: %s, submitted cycle %0d, %s %0d, abort cycle %0d, %s %0d",
                      c.str(),
                      c.submit_cyc,
                      "first retry set features",
                      t_set,
                      t_abort,
                      "completed",
                      c.cpl_cyc
                      ));
    idn_env_log::info("test", $sformatf(
                      "posted retry read: status %s (allowed OK, ABORTED)", idn_status_e'(c.cpl[1])
                      ));
  endtask

  // +abort_fault, a run whose commands left no aborted timed-out read: one read is posted
  // for it after the last command. Sector 0 of block 16, page 0 (the ring of that block), on
  // the first die in die order whose channel has no die timeout or channel reset open and
  // no status failure outstanding, once nothing is outstanding on the die; the die model
  // hangs it. The abort is sent 2,000 cycles after the die took the read (its array stays
  // busy), well before the read timeout: the timeout and channel reset end the read, TIMEOUT
  // (no sector came out), ABORTED allowed as for every aborted timed-out read. It consumes
  // no value of the random sequence, and runs only in a run that would otherwise fail the
  // check, so no other run's trajectory changes.
  task post_tmo_read();
    idn_nand_pkg::idn_nand_die dm;
    idn_cmd c;
    longint t0 = env.evif.ccyc;
    longint t_abort;
    int d = -1;
    while (d < 0) begin
      reap();
      for (int i = 0; i < NUM_DIES && d < 0; i++)
      if (can_hang(i) && !fail_on_ch(i) && !die_busy(i, 0, 0)) d = i;
      if (d >= 0) break;
      if (env.evif.ccyc - t0 > 1_000_000) begin
        idn_env_log::err("test", "+abort_fault: no die could take the posted timed-out read");
        return;
      end
      env.wait_core(200);
    end
    dm = env.refm.die[d];
    c = mk(IDN_OPC_READ, d, 2'b01, 16, 0, 32'h1, CFG.T_MIN);
    c.flags[IDN_FLAG_IRQ] = 1;
    hang(c, d % 4, 1, 0);
    if (n_open() > max_open) max_open = n_open();
    allow(c, IDN_ST_ABORTED);
    abf.push_back(c);
    t0 = env.evif.ccyc;
    while (dm.hang_read && !c.done) begin
      if (env.evif.ccyc - t0 > 1_000_000) begin
        idn_env_log::err("test", $sformatf("%s: posted hang never taken by the die", c.str()));
        return;
      end
      env.wait_core(100);
    end
    env.wait_core(2000);
    if (c.done) begin
      idn_env_log::err("test", $sformatf(
                       "%s: posted timed-out read completed before its abort", c.str()));
      return;
    end
    t_abort = env.evif.ccyc;
    env.fw.abort(c.tag);
    n_abf[2]++;
    wait_done(c);
    reap();
    idn_env_log::info("test", $sformatf(
                      "posted timed-out read: %s, submitted cycle %0d, abort cycle %0d, %s %0d",
                      c.str(),
                      c.submit_cyc,
                      t_abort,
                      "completed",
                      c.cpl_cyc
                      ));
    idn_env_log::info(
        "test", $sformatf(
        "posted timed-out read: status %s (allowed TIMEOUT, ABORTED)", idn_status_e'(c.cpl[1])));
  endtask

  task chk_free();
    env.wait_core(500);
    if (env.evif.buf_free != 16'(CFG.BUF_SECTORS))
      idn_env_log::err(
          "test", $sformatf(
          "at the end: %0d of %0d buffer slots free", env.evif.buf_free, CFG.BUF_SECTORS));
  endtask

  task body();
    int unsigned ncmd;
    if (!$value$plusargs("ncmd=%d", ncmd)) ncmd = 160;
    if (!$value$plusargs("sfail_pm=%d", sfail_pm)) sfail_pm = 0;
    if (!$value$plusargs("tmo_pm=%d", tmo_pm)) tmo_pm = 0;
    if (!$value$plusargs("abort_pm=%d", abort_pm)) abort_pm = 0;
    fast_nand();
    tmo_multi   = $test$plusargs("tmo_multi");
    abort_fault = $test$plusargs("abort_fault");
    if (abort_fault) begin
      // Read retry: feature address and distinct levels; entry 3 clears the planted errors.
      env.regs.write(idn_reg_model::OPT0 + 16'(4 * IDN_OPT_RETRY_FADDR), {23'd0, 1'b1, RETRY_FADDR
                     });
      for (int i = 0; i < 16; i++)
      env.regs.write(idn_reg_model::RETRY0 + 16'(4 * i), 32'h1000_0000 + 32'(i * 32'h0101));
      env.regs.write(idn_reg_model::RETRY_DEFAULT, 32'h0000_0000);
      env.sync_ctl();
      retry_level = env.regs.get(idn_reg_model::RETRY0 + 16'(4 * 3));
    end
    if (tmo_pm != 0) begin
      idn_unit_probe::max_keep = 1_000_000;  // the issue check looks back over the whole test
      env.sb.expect_err_irq = 1000;  // CH_RESET after each timeout
      env.regs.write(idn_reg_model::TMO0 + 16'(4 * IDN_TMO_READ), 20000);
      env.regs.write(idn_reg_model::TMO0 + 16'(4 * IDN_TMO_PROG), 40000);
      env.regs.write(idn_reg_model::TMO0 + 16'(4 * IDN_TMO_ERASE), 60000);
      env.regs.write(idn_reg_model::TIM0 + 16'(4 * IDN_TIM_RST), 1200);
      env.sync_ctl();
    end
    for (int d = 0; d < NUM_DIES; d++)
      for (int b = 0; b < BLKS; b++) begin
        next_page[d][b] = 0;
        blk_unc[d][b]   = 0;
      end
    for (int n = 0; n < ncmd; n++) begin
      int unsigned d = $urandom_range(NUM_DIES - 1, 0);
      int unsigned bi = $urandom_range(BLKS - 1, 0);
      int unsigned blk = 16 + bi;
      int unsigned ring = (d + bi) % 4;
      int unsigned kind = $urandom_range(99, 0);
      bit bell = ($urandom_range(3, 0) != 0);
      bit fail = 0, tmo = 0, abrt = 0, late = 0;
      bit abf_tmo, hang_ok;
      bit aim = 0;  // a read of a programmed page while the retry read's aim is pending
      longint aim_wait = 0;
      idn_cmd c;
      reap();
      // No command to the die of an open timeout, none to a block whose erase may be cut.
      if (hung.exists(d / DPC) && !hung[d/DPC].done && d == hung[d/DPC].die) continue;
      if (blk_unc[d][bi]) continue;
      if (kind < 30) begin
        int unsigned pg = next_page[d][bi];
        if (pg == PAGES) begin
          bit busy = 0;
          for (int q = 0; q < PAGES; q++) if (pages[d][bi][q].reads_out != 0) busy = 1;
          if (busy) continue;
          if (fail_on_die(d)) continue;  // a status failure goes to the command it was meant for
          c = mk(IDN_OPC_ERASE, d, 2'b11, blk, 0);
          if (want_sfail(n, ncmd) && !win_open(d) && !die_busy(d, 0, 1)) begin
            logic [1:0] fp = CFG.PLANES > 1 ? 2'($urandom_range(3, 1)) : 2'b01;
            fail = 1;
            for (int p = 0; p < 2; p++) if (fp[p]) env.refm.inject_erase_fail(d, p);
          end
          next_page[d][bi] = fail ? PAGES : 0;
          for (int q = 0; q < PAGES; q++) pages[d][bi].delete(q);
        end else begin
          pinfo_t pi;
          if (fail_on_die(d)) continue;
          pi.planes = CFG.PLANES > 1 ? 2'($urandom_range(3, 1)) : 2'b01;
          pi.t = rnd_t();
          c = mk(IDN_OPC_PROGRAM, d, pi.planes, blk, pg, '0, pi.t);
          pi.prog = c;
          pi.reads_out = 0;
          pi.unc = 0;
          if (want_sfail(n, ncmd) && !win_open(d) && !die_busy(d, 1, 0)) begin
            logic [1:0] fp;
            fail = 1;
            do fp = 2'($urandom_range(3, 1)) & pi.planes; while (fp == 0);
            for (int p = 0; p < 2; p++) if (fp[p]) env.refm.inject_prog_fail(d, p);
          end else pages[d][bi][pg] = pi;
          next_page[d][bi] = pg + 1;
        end
      end else if (kind < 80) begin
        int unsigned pg = $urandom_range(PAGES - 1, 0);
        if (pages[d][bi].exists(pg)) begin
          pinfo_t pi;
          logic [1:0] pl;
          // +abort_fault without a retry read by the middle of the run: this read waits until
          // its page can take one (program completed, no read of it outstanding).
          aim = abort_fault && n_abf[0] == 0 && n >= ncmd / 2;
          if (aim && !pages[d][bi][pg].unc) begin
            longint tw = env.evif.ccyc;
            wait_page(d, bi, pg);
            aim_wait = env.evif.ccyc - tw;
          end
          pi = pages[d][bi][pg];
          pl = pi.planes;
          if (pi.unc) begin
            if (aim) aim_note(n, d, bi, pg, aim_wait, "not taken: its page is uncertain");
            continue;
          end
          if (pl == 2'b11 && $urandom_range(1, 0)) pl = 2'($urandom_range(2, 1));
          c = mk(IDN_OPC_READ, d, pl, blk, pg, rnd_mask(pl), pi.t);
          if (pi.prog.done && pi.reads_out == 0 && $urandom_range(1, 0)) inject(c, pi.t);
          pages[d][bi][pg].reads_out++;
          reads.push_back(c);
        end else begin
          // A page not programmed since the last erase: erased sectors.
          if (pg < next_page[d][bi]) continue;
          c = mk(IDN_OPC_READ, d, 2'b11, blk, pg, rnd_mask(2'b11), rnd_t());
        end
      end else if (kind < 85) begin
        c = mk(IDN_OPC_READ, d, 2'b01, blk, 0, '0, CFG.T_MAX + 1);  // invalid t
      end else begin
        case ($urandom_range(
            2, 0
        ))
          0: begin
            c = mk(IDN_OPC_READ_ID, d, 2'b00, 0, 0);
            c.feat_addr = 8'h00;
          end
          1: c = mk(IDN_OPC_GET_FEAT, d, 2'b00, 0, 0);
          default: c = mk(IDN_OPC_READ_STATUS, d, 2'b00, 0, 0);
        endcase
      end
      c.flags[IDN_FLAG_IRQ] = $urandom_range(3, 0) != 0;
      // +abort_fault without an aborted timed-out read by the middle of the run: the next
      // read that can hang does, and is aborted.
      abf_tmo = abort_fault && (n_abf[2] == 0) && (n >= ncmd / 2) && c.is_rd();
      // (want_multi and draw run only where they ran before: other seeds keep their draws)
      hang_ok = !fail && kind < 80 && c.t <= CFG.T_MAX && can_hang(d);
      if (hang_ok && (want_multi() || draw(tmo_pm) || abf_tmo)) tmo = !fail_on_ch(d);
      if (!fail && !tmo && draw(abort_pm)) abrt = 1;
      // +abort_fault: a read that needs a retry, a status failure or a timed-out read.
      if (abort_fault && !tmo && c.opc == IDN_OPC_READ && c.chk_result && c.t <= CFG.T_MAX) begin
        bit pgd = pages[d][bi].exists(c.page);
        if (pgd && retry_read(c, n_abf[0] == 0 && n >= ncmd / 2)) abrt = 1;
      end
      if (abort_fault && fail && (n_abf[1] == 0 || $urandom_range(1, 0))) abrt = 1;
      if (abrt && (fail || c.retry_ctl != 0)) n_abf[fail?1 : 0]++;
      if (aim) begin
        pinfo_t pa = pages[d][bi][c.page];
        aim_note(n, d, bi, c.page, aim_wait,
                 tmo ? "not taken: it takes a die timeout" : c.retry_ctl != 0 ? "taken" : $sformatf(
                 "not taken: program done %0d, reads of the page outstanding %0d",
                 pa.prog.done,
                 pa.reads_out - 1
                 ));
      end
      if (abrt && fail) abf.push_back(c);
      if (tmo) begin
        hang(c, ring, bell, bi);
        if (n_open() > max_open) max_open = n_open();
        if (abort_fault && c.is_rd() && ($urandom_range(1, 0) || abf_tmo)) begin
          n_abf[2]++;
          allow(c, IDN_ST_ABORTED);
          abf.push_back(c);
          abort_later(c, $urandom_range(30000, 500));
        end
      end else begin
        env.fw.submit(c, ring, -1, bell);
        outs.push_back(c);
        if (c.opc == IDN_OPC_READ_STATUS) c.chk_result = 0;  // the die may be busy
        if (fail) begin
          n_sfail++;
          add_watch(c, bi, 0, 1);
        end
        if (win_open(d) && (c.is_pg() || c.opc == IDN_OPC_ERASE)) begin
          allow(c, IDN_ST_RESET_ABORT);
          uncertain(c, bi);
        end
        if (abrt) begin
          n_abort++;
          allow(c, IDN_ST_ABORTED);
          c.chk_result  = 0;
          c.chk_cbits   = 0;
          c.chk_retries = 0;
          if (c.is_pg() || c.opc == IDN_OPC_ERASE) uncertain(c, bi);
          if (c.is_rd() && c.chk_data) begin
            // Checked once it completed, unless ABORTED.
            saved_chk[c.id] = c.exp_chk;
            foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
            late = 1;
          end
          add_watch(c, bi, late, 0);
          abort_later(c, $urandom_range(2500, 0));
        end
      end
      if (!bell) begin
        // The doorbell follows with the next command of the ring, or here after a pause.
        env.wait_core($urandom_range(200, 0));
        env.fw.doorbell(ring);
      end
      if ($urandom_range(7, 0) == 0) env.wait_core($urandom_range(3000, 0));
    end
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    if (abort_fault && n_abf[0] == 0) begin
      idn_env_log::info("test", $sformatf(
                        "+abort_fault: no retry read taken by the last command (%0d %s)",
                        n_aim,
                        "reads of a programmed page considered after the middle of the run"
                        ));
      post_retry_read();
    end
    if (abort_fault && n_abf[2] == 0) post_tmo_read();
    env.fw.wait_idle();
    reap();
    if (sfail_pm != 0 || tmo_pm != 0 || abort_pm != 0) chk_free();
    // A fault that was asked for and never injected is a check that did not run.
    if (sfail_pm != 0 && n_sfail == 0) idn_env_log::err("test", "no status failure injected");
    if (abort_pm != 0 && n_abort == 0) idn_env_log::err("test", "no abort injected");
    if (tmo_pm != 0 && n_tmo == 0) idn_env_log::err("test", "no die timeout injected");
    if (tmo_multi && max_open < 2)
      idn_env_log::err("test", $sformatf(
                       "+tmo_multi: at most %0d die timeout open at once", max_open));
    if (abort_fault) begin
      string what[3] = '{"read that needs a retry", "status failure", "timed-out read"};
      for (int k = 0; k < 3; k++)
      if (n_abf[k] == 0) idn_env_log::err("test", {"+abort_fault: no aborted ", what[k]});
    end
    if (tmo_multi || abort_fault)
      idn_env_log::info("test", $sformatf(
                        "%0d die timeouts open at once at most; aborted with a fault: %s",
                        max_open,
                        $sformatf(
                            "%0d retry reads, %0d status failures, %0d timed-out reads",
                            n_abf[0],
                            n_abf[1],
                            n_abf[2]
                        )
                        ));
    if (n_tmo != 0) begin
      if (!env.fw.err_irq_seen[idn_reg_model::IRQ_CH_RESET])
        idn_env_log::err("test", "die timeouts without an error interrupt with CH_RESET");
      else env.cov.sample_event(idn_cov::EV_TMO_CH_RESET);
    end
    idn_env_log::info("test", $sformatf(
                      "%0d status failures, %0d die timeouts, %0d aborts (%0d ABORTED), %0d %s",
                      n_sfail,
                      n_tmo,
                      n_abort,
                      n_aborted,
                      n_cut,
                      "RESET_ABORT"
                      ));
  endtask

  // +abort_fault, one read in two (of a page with no read outstanding, after its program
  // completed; every such read once none was taken by the middle of the run): the first selected sector not yet above t gets t+1 errors that the level
  // of retry entry 3 clears, and the read runs with retry (three attempts from entry 2).
  // now: none yet by the middle of the run, take the next one that can.
  function bit retry_read(idn_cmd c, bit now);
    pinfo_t pi = pages[c.die][c.block-16][c.page];
    if (!pi.prog.done || pi.reads_out != 1) return 0;
    if (!now && $urandom_range(1, 0)) return 0;
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      int unsigned have;
      if (!c.sect_mask[b]) continue;
      r = env.refm.pg(c.die, b / IDN_SPP_MAX, c.block, c.page);
      have = r.nerr(b % IDN_SPP_MAX, 0);
      if (have > c.t) continue;
      env.refm.inject_errors(c.die, b / IDN_SPP_MAX, c.block, c.page, b % IDN_SPP_MAX,
                             c.t + 1 - have, c.t, 0, 1, retry_level);
      c.retry_ctl   = 8'h83;
      c.retry_first = 8'h02;
      return 1;
    end
    return 0;
  endfunction

  // Random errors in the selected sectors, keeping each sector at or below t, except now
  // and then one sector at t+1.
  function void inject(idn_cmd c, int unsigned t);
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      int unsigned have, n;
      if (!c.sect_mask[b]) continue;
      r = env.refm.pg(c.die, b / IDN_SPP_MAX, c.block, c.page);
      have = r.nerr(b % IDN_SPP_MAX, 0);
      if (have > t) continue;
      n = $urandom_range(t - have, 0);
      if ($urandom_range(15, 0) == 0) n = t + 1 - have;
      env.refm.inject_errors(c.die, b / IDN_SPP_MAX, c.block, c.page, b % IDN_SPP_MAX, n, t,
                             $urandom_range(3, 0));
    end
  endfunction
endclass

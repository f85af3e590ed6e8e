// idn_test_cb_random: random traffic with copybacks mixed in (+cb_pct, default 15 percent of
// the commands) on all dies and rings, with back-pressure, on a fixed seed. Four blocks per
// die, block k on ring k, so that every command touching a block (a copyback touches its
// source and destination blocks, both of index k) goes through one ring and the reference
// model's submission order is the fetch order. The stimulus picks pages from the reference
// model's page states: programs of erased pages (one or two planes, random t), reads of
// programmed pages (random sector subsets, bit errors up to t on pages not yet injected),
// copybacks of programmed pages to erased pages of any die (random sector subsets,
// random destination t), erases of full blocks. The reference model tracks the page contents
// through the copybacks and predicts every completion; the scoreboard checks every
// completion, host byte and programmed or copied page on the die. Faults (per mille):
// +sfail_pm a destination or program status failure on random planes, injected only on a
// die with no program or copyback outstanding (at least one per run: want_sfail) and
// withdrawn at once when the prediction did not consume it (a copyback whose read fails);
// +unc_pm a t+1 sector that the read at retry entry 3 clears, read or copied with retry
// (three attempts from entry 2) or without;
// +abort_pm an abort after a random delay of a command without an injected failure: the
// predicted status or ABORTED, the pages it writes unknown from then on (never read or
// copied, erased before reuse). At the end every buffer slot is free (free-count probe).
// Plusargs: +ncmd=<n> (default 120), +bp=<ready percent> (default 70).
class idn_test_cb_random extends idn_test_cb_base;
  localparam int unsigned NBLK = 4;  // blocks per die, block k on ring k
  localparam int unsigned BLK0 = 600;
  localparam int unsigned PAGES = 6;  // pages per block
  int unsigned cb_pct = 15, sfail_pm = 0, unc_pm = 0, abort_pm = 0;
  int unsigned n_kind[5];  // program, read, copyback, erase, aborts
  int unsigned n_sfail, n_unc;
  int unsigned n_done, n_target;  // commands posted so far, commands to post
  idn_cmd outs[$];
  bit flipped[longint];  // pages that got bit errors once
  idn_cmd fail_cmd[int];  // die -> the command with a status failure injected

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    int unsigned bp = 70;
    void'($value$plusargs("bp=%d", bp));
    env.cfg.backpressure(bp);
    env.set_watchdog(40_000_000);
  endfunction

  function int unsigned rnd_t();
    return $urandom_range(CFG.T_MAX, CFG.T_MIN);
  endfunction

  function logic [31:0] rnd_mask(logic [1:0] planes);
    logic [31:0] m;
    if ($urandom_range(1, 0)) return full_mask(planes);
    do m = $urandom() & full_mask(planes); while (m == 0);
    return m;
  endfunction

  function bit draw(int unsigned pm);
    if (pm == 0) return 0;
    return $urandom_range(999, 0) < pm;
  endfunction

  // Whether a status failure can be injected depends on what the die still has outstanding;
  // so that every run with +sfail_pm injects at least one, a run without one by the middle
  // of its commands injects at the next program or copyback that can take it.
  function bit want_sfail();
    if (sfail_pm != 0 && n_sfail == 0 && n_done >= n_target / 2) return 1;
    return draw(sfail_pm);
  endfunction

  // Page state over the planes: 0 erased, 1 programmed with ECC at one t (t returned),
  // 2 anything else (mixed, raw or unknown).
  function int page_state(int unsigned d, logic [1:0] planes, int unsigned b, int unsigned g,
                          output int unsigned t);
    int st = -1;
    t = 0;
    for (int p = 0; p < 2; p++) begin
      idn_ref_page r;
      if (!planes[p]) continue;
      r = env.refm.pg(d, p, b, g);
      for (int i = 0; i < SPP; i++) begin
        int s = (r.st[i] == idn_ref_page::PG_ERASED) ? 0 : (r.st[i] == idn_ref_page::PG_PROG) ?
            1 : 2;
        if (st < 0) st = s;
        else if (st != s) return 2;
      end
      if (st == 1) begin
        if (t != 0 && r.t != t) return 2;
        t = r.t;
      end
    end
    return st;
  endfunction

  function logic [1:0] rnd_planes();
    return (CFG.PLANES > 1 && $urandom_range(1, 0)) ? 2'b11 : 2'b01;
  endfunction

  // A page of die d, block b in state want on the planes; -1 when none.
  function int find_page(int unsigned d, logic [1:0] planes, int unsigned b, int want,
                         output int unsigned t);
    int unsigned g0 = $urandom_range(PAGES - 1, 0);
    for (int k = 0; k < PAGES; k++) begin
      int unsigned g = (g0 + k) % PAGES;
      if (page_state(d, planes, b, g, t) == want) return g;
    end
    return -1;
  endfunction

  // A command with an injected status failure outstanding on die d: no other program or
  // copyback to the die until it completed (the die takes the failure at its next program,
  // and a copyback's program may run after a later host program of the die).
  function bit fail_locked(int unsigned d);
    return fail_cmd.exists(d) && !fail_cmd[d].done;
  endfunction

  // Programs and copybacks outstanding whose destination is die d.
  function bit prog_out(int unsigned d);
    foreach (outs[i]) begin
      if (outs[i].done) continue;
      if (outs[i].is_pg() && outs[i].die == d) return 1;
      if (outs[i].is_cb() && outs[i].dst_die == d) return 1;
    end
    return 0;
  endfunction

  // Bit errors up to t in every selected sector of a programmed page not injected before;
  // with unc, t+1 in one sector, cleared at retry entry 3.
  function void inject(idn_cmd c, bit unc);
    longint k = idn_ref_model::key(c.die, 0, c.block, c.page);
    logic [31:0] lv = env.regs.get(idn_reg_model::RETRY0 + 16'(4 * 3));
    int unsigned bu = 32;
    if (flipped.exists(k)) return;
    flipped[k] = 1;
    if (unc) begin
      do bu = $urandom_range(31, 0); while (!c.sect_mask[bu]);
    end
    for (int b = 0; b < 32; b++) begin
      if (!c.sect_mask[b]) continue;
      if (b == bu)
        env.refm.inject_errors(c.die, b / IDN_SPP_MAX, c.block, c.page, b % IDN_SPP_MAX, c.t + 1,
                               c.t, 0, 1, lv);
      else
        env.refm.inject_errors(c.die, b / IDN_SPP_MAX, c.block, c.page, b % IDN_SPP_MAX,
                               $urandom_range(c.t, 0), c.t, $urandom_range(2, 0));
    end
    if (unc) begin
      n_unc++;
      if ($urandom_range(1, 0)) begin
        c.retry_ctl   = 8'h83;
        c.retry_first = 8'h02;
      end
    end
  endfunction

  // Pages the command writes become unknown (it may be aborted).
  function void writes_unknown(idn_cmd c);
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      if (!c.sect_mask[b]) continue;
      if (c.is_cb()) r = env.refm.pg(c.dst_die, b / IDN_SPP_MAX, c.dst_block, c.dst_page);
      else if (c.is_pg()) r = env.refm.pg(c.die, b / IDN_SPP_MAX, c.block, c.page);
      else continue;
      r.st[b%IDN_SPP_MAX] = idn_ref_page::PG_UNKNOWN;
    end
  endfunction

  function void allow(idn_cmd c, idn_status_e st);
    if (!c.any_status) begin
      c.any_status = 1;
      c.alt_status = '{c.exp_status};
    end
    c.alt_status.push_back(st);
  endfunction

  task abort_later(idn_cmd c, int unsigned dly);
    fork
      begin
        env.wait_core(dly);
        if (!c.done) env.fw.abort(c.tag);
      end
    join_none
  endtask

  // One command of the batch on ring b (block index b). Returns 0 when nothing fitted.
  task one(int unsigned b, output bit ok, output idn_cmd c);
    int unsigned d = $urandom_range(NUM_DIES - 1, 0);
    int unsigned blk = BLK0 + b;
    int unsigned t, t2, kind;
    logic [1:0] pl = rnd_planes();
    int g, g2;
    bit fail = 0;
    int unsigned fp = 0;
    int unsigned r = $urandom_range(99, 0);
    ok = 0;
    c = null;
    kind = (r < cb_pct) ? 2 : (r < cb_pct + (100 - cb_pct) / 2) ? 0 : 1;
    if (kind == 0) begin  // program
      g = find_page(d, pl, blk, 0, t);
      if (fail_locked(d)) return;
      if (g < 0) kind = 3;
      else begin
        c = mk(IDN_OPC_PROGRAM, d, pl, blk, g, '0, rnd_t());
        if (want_sfail() && !prog_out(d)) begin
          fp = pl[1] ? $urandom_range(1, 0) : 0;
          env.refm.inject_prog_fail(d, fp);
          fail = 1;
        end
      end
    end
    if (kind == 1 || kind == 2) begin  // read or copyback source
      g = find_page(d, pl, blk, 1, t);
      if (g < 0) return;
      if (kind == 1) c = mk(IDN_OPC_READ, d, pl, blk, g, rnd_mask(pl), t);
      else begin
        int unsigned dd = $urandom_range(NUM_DIES - 1, 0);
        g2 = find_page(dd, pl, blk, 0, t2);
        if (g2 < 0 || fail_locked(dd)) return;
        c = mk_cb(d, pl, blk, g, rnd_mask(pl), t, dd, blk, g2, rnd_t());
        if (want_sfail() && !prog_out(dd)) begin
          fp = pl[1] ? $urandom_range(1, 0) : 0;
          env.refm.inject_prog_fail(dd, fp);
          fail = 1;
        end
      end
      inject(c, draw(unc_pm));
    end
    if (kind == 3) begin  // erase of a block with no erased page left on these planes
      int unsigned tt;
      if (find_page(d, 2'b11 & (CFG.PLANES > 1 ? 2'b11 : 2'b01), blk, 0, tt) >= 0) return;
      c = mk(IDN_OPC_ERASE, d, CFG.PLANES > 1 ? 2'b11 : 2'b01, blk, 0);
      for (int p = 0; p < 2; p++)
      for (int gg = 0; gg < PAGES; gg++)
      if (flipped.exists(idn_ref_model::key(d, 0, blk, gg)))
        flipped.delete(idn_ref_model::key(d, 0, blk, gg));
    end
    env.fw.submit(c, b, -1, 0);
    if (fail) begin
      int unsigned fd = c.is_cb() ? c.dst_die : c.die;
      if (c.exp_status != IDN_ST_PROG_FAIL) begin
        // Not consumed (the copyback's read fails): withdrawn, no program of the die is out.
        env.refm.die[fd].fail_prog[fp]--;
        env.refm.pend_prog_fail[fd][fp]--;
      end else begin
        n_sfail++;
        fail_cmd[fd] = c;
      end
    end
    n_kind[kind]++;
    if (!fail && kind != 3 && draw(abort_pm)) begin
      allow(c, IDN_ST_ABORTED);
      c.chk_result  = 0;
      c.chk_cbits   = 0;
      c.chk_retries = 0;
      if (c.is_rd()) foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
      writes_unknown(c);
      abort_later(c, $urandom_range(6000, 10));
      n_kind[4]++;
    end
    outs.push_back(c);
    ok = 1;
  endtask

  task body();
    int unsigned ncmd = 120, n = 0;
    bit drained = 0;
    void'($value$plusargs("ncmd=%d", ncmd));
    n_target = ncmd;
    void'($value$plusargs("cb_pct=%d", cb_pct));
    void'($value$plusargs("sfail_pm=%d", sfail_pm));
    void'($value$plusargs("unc_pm=%d", unc_pm));
    void'($value$plusargs("abort_pm=%d", abort_pm));
    retry_setup();
    fast_nand();
    // Every block starts with a few programmed pages on every die.
    for (int d = 0; d < NUM_DIES; d++)
      for (int b = 0; b < NBLK; b++) begin
        idn_cmd p = mk(IDN_OPC_PROGRAM, d, planes2, BLK0 + b, 0, '0, rnd_t());
        env.fw.submit(p, b, -1, 0);
        outs.push_back(p);  // outstanding programs keep status failures off their die
      end
    for (int r = 0; r < 4; r++) env.fw.doorbell(r);
    for (int tries = 0; n < ncmd && tries < 50 * ncmd; tries++) begin
      int unsigned nb = $urandom_range(4, 1);
      bit used[4] = '{0, 0, 0, 0};
      for (int k = 0; k < nb; k++) begin
        int unsigned b = $urandom_range(NBLK - 1, 0);
        bit ok;
        idn_cmd c;
        one(b, ok, c);
        if (ok) begin
          used[b] = 1;
          n++;
          n_done = n;
        end
      end
      for (int r = 0; r < 4; r++) if (used[r]) env.fw.doorbell(r);
      // No status failure by three quarters of the run: every die has had a program or a
      // copyback outstanding whenever one was drawn (many dies, many tags); drain once so
      // that the next program or copyback takes it.
      if (sfail_pm != 0 && n_sfail == 0 && n >= 3 * ncmd / 4 && !drained) begin
        env.fw.wait_idle(10_000_000);
        drained = 1;
      end
      if ($urandom_range(3, 0) == 0) env.wait_core($urandom_range(3000, 100));
      // Completed commands leave the outstanding list.
      for (int i = outs.size() - 1; i >= 0; i--) if (outs[i].done) outs.delete(i);
    end
    env.fw.wait_idle(10_000_000);
    idn_env_log::info("test", $sformatf(
                      "%0d programs, %0d reads, %0d copybacks, %0d erases, %0d aborts, %s",
                      n_kind[0],
                      n_kind[1],
                      n_kind[2],
                      n_kind[3],
                      n_kind[4],
                      $sformatf(
                          "%0d status failures, %0d t+1 sectors; %0d copybacks checked, %0d %s",
                          n_sfail,
                          n_unc,
                          env.sb.n_cb,
                          env.sb.n_cb_flash,
                          "destination pages on the die"
                      )
                      ));
    if (n_kind[2] == 0) idn_env_log::err("test", "no copyback posted");
    if (sfail_pm != 0 && n_sfail == 0) idn_env_log::err("test", "no status failure injected");
    if (abort_pm != 0 && n_kind[4] == 0) idn_env_log::err("test", "no abort");
    chk_free("at the end");
  endtask
endclass

// idn_test_cb_fair: fairness of the copyback credit hold at the top level (front-end
// chapter, Die credits and the copyback credit hold: Fairness, and the bound after a
// release). Ring 0 posts one-plane copybacks from die A to die B back to back (the same four
// source pages of die A in turn, each onto a new page of die B); rings 1..3 post one-plane
// reads of their own pages (a block per ring and die, programmed first), so no block is
// touched by two rings and the reference model's order is each ring's: +rd=both (default)
// on A and B, +rd=src on A only. With reads on B, the scheduler's read priority on B
// holds the copybacks' program entries there (die scheduler chapter: reads first), so the
// copybacks complete slowly and ring 0 is held by its tags, not by the front end; +rd=src
// leaves B to the copyback programs, and the two dies' credits are what the rings compete
// for in the front end (B's never short: at most a quarter of the tags are copybacks). Weights 1,
// 1, 1, 1; every ring keeps up to a quarter of the tags open (submitted, not completed), so
// every ring stays backlogged on the two dies and the die credits are what they compete
// for. A is die 0 and B the first die of channel 1. Over a window of +win=<cycles> (default
// 200,000) after a warm-up of 20,000 cycles the test counts the commands the scheduler
// accepts per ring (unit probe) and checks: every ring's share within 25 % of its weight
// share (the specification's tolerance with every ring backlogged and equal weights), the
// lower limit only for a ring that was at its tag limit in less than a tenth of the window's
// cycles (a ring at its limit has nothing to dispatch: in boot, 16 tags, the copyback ring's
// commands stay open much longer than the reads), and every ring at least half of its weight
// share (no starvation); the
// longest time from one copyback's acceptance to the next of ring 0 (ring 0 backlogged: its
// next copyback is at the head meanwhile) within the specification's bound B, computed with
// the scheduler's LIVE_BOUND of the top level (1,000,000 cycles). Every completion, read
// data and destination page is checked by the scoreboard. Printed: the dispatches per ring,
// the copybacks and reads completed, the longest and the mean copyback interval.
class idn_test_cb_fair extends idn_test_cb_base;
  localparam int unsigned SBLK = 40;  // copyback source block on A
  localparam int unsigned DBLK = 200;  // first copyback destination block on B
  localparam int unsigned RBLK = 50;  // reader blocks: RBLK + ring on A and on B
  localparam int unsigned NSRC = 4;  // source pages
  localparam int unsigned NRPG = 2;  // reader pages per block
  localparam int unsigned WARM = 20_000;
  localparam int unsigned LIVE = 1_000_000;  // LIVE_BOUND of the top level's scheduler
  int unsigned win = 200_000;
  bit rd_both = 1;
  int unsigned da, db;
  int unsigned ring_of[int];  // tag -> ring of its latest submission
  int unsigned disp[4];  // accepted in the window
  int unsigned open_n[4];  // submitted, not completed
  int unsigned n_cb_in;
  int unsigned cap;  // open commands per ring
  longint n_cyc, n_cap[4];  // window cycles, and those with the ring at its tag limit
  longint last_cb, max_gap, sum_gap;
  bit in_win, stop_feed, stop_mon;
  idn_cmd outs[4][$];

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    string rd;
    void'($value$plusargs("win=%d", win));
    if ($value$plusargs("rd=%s", rd)) rd_both = (rd != "src");
    foreach (env.cfg.weight[r]) env.cfg.weight[r] = 1;
    env.set_watchdog(longint'(win) * 20 + 4_000_000);
  endfunction

  task monitor();
    while (!stop_mon) begin
      @(negedge env.evif.clk_core);
      if (in_win) begin
        n_cyc++;
        for (int r = 0; r < 4; r++) if (open_n[r] >= cap) n_cap[r]++;
      end
      foreach (idn_unit_probe::chev[k]) begin
        idn_unit_probe::chev_t v = idn_unit_probe::chev[k];
        int unsigned r;
        if (v.what != 2 || !ring_of.exists(v.tag0)) continue;
        r = ring_of[v.tag0];
        if (in_win) disp[r]++;
        if (r == 0) begin
          if (in_win && last_cb != 0) begin
            longint g = v.cyc - last_cb;
            if (g > max_gap) max_gap = g;
            sum_gap += g;
            n_cb_in++;
          end
          last_cb = v.cyc;
        end
      end
      idn_unit_probe::chev.delete();
    end
  endtask

  // Completed commands leave the open counts.
  function void reap_open();
    for (int r = 0; r < 4; r++)
    for (int i = outs[r].size() - 1; i >= 0; i--)
    if (outs[r][i].done) begin
      outs[r].delete(i);
      open_n[r]--;
    end
  endfunction

  task feed();
    int unsigned k = 0;
    int unsigned t = t_lo;
    while (!stop_feed) begin
      bit any = 0;
      reap_open();
      for (int r = 0; r < 4; r++) begin
        idn_cmd c;
        if (open_n[r] >= cap || env.fw.tag_free.size() == 0) continue;
        if (r == 0) begin
          c = mk_cb(da, 2'b01, SBLK, k % NSRC, '0, t, db, DBLK + k / 256, k % 256, t);
          k++;
        end else begin
          int unsigned die = (rd_both && $urandom_range(1, 0)) ? db : da;
          c = mk(IDN_OPC_READ, die, 2'b01, RBLK + r, $urandom_range(NRPG - 1, 0), '0, t);
        end
        env.fw.submit(c, r);
        ring_of[c.tag] = r;
        outs[r].push_back(c);
        open_n[r]++;
        any = 1;
      end
      if (!any) @(negedge env.evif.clk_host);
    end
  endtask

  task body();
    int unsigned t = t_lo;
    int unsigned tw = 0, wt = 0;
    longint t0;
    longint bound, l, d, dmax;
    da  = 0;
    db  = (NUM_CH > 1) ? DPC : 1;
    cap = CFG.NUM_TAGS / 4;
    fast_nand();
    // Sources and reader pages, programmed first.
    for (int g = 0; g < NSRC; g++) env.fw.submit(mk(IDN_OPC_PROGRAM, da, 2'b01, SBLK, g, '0, t), 0);
    for (int r = 1; r < 4; r++)
      for (int g = 0; g < NRPG; g++) begin
        env.fw.submit(mk(IDN_OPC_PROGRAM, da, 2'b01, RBLK + r, g, '0, t), r);
        if (rd_both) env.fw.submit(mk(IDN_OPC_PROGRAM, db, 2'b01, RBLK + r, g, '0, t), r);
      end
    env.fw.wait_idle(2_000_000);
    idn_unit_probe::chev.delete();
    fork
      monitor();
      feed();
    join_none
    env.wait_core(WARM);
    t0 = env.evif.ccyc;
    in_win = 1;
    env.wait_core(win);
    in_win = 0;
    stop_feed = 1;
    env.fw.wait_idle(4_000_000);
    stop_mon = 1;
    // The bound of the specification for ring 0 (weights 1: T = 3), with the top level's
    // LIVE_BOUND and DIE_Q_DEPTH: B = (T + ceil(T / Q)) (L + DMAX) + DMAX + L + 1 + D.
    l = LIVE;
    d = 1 + (2 + 3) * (512 / CFG.AXI_DW + 5) + idn_xor_ctxs(CFG);
    dmax = 1 + (2 + 4) * (512 / CFG.AXI_DW + 5) + idn_xor_ctxs(CFG);
    bound = (3 + (3 + CFG.DIE_Q_DEPTH - 1) / CFG.DIE_Q_DEPTH) * (l + dmax) + dmax + l + 1 + d;
    foreach (disp[r]) tw += disp[r];
    $display("%s", $sformatf(
                       "IDN-MEASURE cb_fair: %0d cycles, dies %0d and %0d: %s %0d %0d %0d %0d",
                       win, da, db, "commands accepted per ring (copybacks, reads x3)", disp[0],
                       disp[1], disp[2], disp[3]));
    $display("%s", $sformatf(
                       "IDN-MEASURE cb_fair: copyback interval longest %0d, mean %0d %s %0d)",
                       max_gap, (n_cb_in > 0) ? sum_gap / n_cb_in : 0, "cycles (bound B", bound));
    if (n_cb_in < 8) idn_env_log::err("test", $sformatf("%0d copybacks in the window", n_cb_in));
    if (max_gap > bound)
      idn_env_log::err("test", $sformatf("copyback interval %0d above B %0d", max_gap, bound));
    for (int r = 0; r < 4; r++) begin
      real share = (tw > 0) ? real'(disp[r]) / real'(tw) : 0.0;
      real at_cap = (n_cyc > 0) ? real'(n_cap[r]) / real'(n_cyc) : 0.0;
      $display("%s", $sformatf(
                         "IDN-MEASURE cb_fair: ring %0d share %0.3f (weight share 0.250), %s %0.3f",
                         r, share, "at its tag limit", at_cap));
      if (share > 1.25 * 0.25 || (at_cap < 0.1 && share < 0.75 * 0.25))
        idn_env_log::err("test", $sformatf(
                         "ring %0d share %0.3f, weight share 0.250 (25 %% allowed)", r, share));
      if (share < 0.5 * 0.25)
        idn_env_log::err("test", $sformatf(
                         "ring %0d share %0.3f, below half its weight share", r, share));
    end
  endtask
endclass

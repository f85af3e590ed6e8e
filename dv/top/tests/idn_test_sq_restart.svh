// idn_test_sq_restart: descriptor fetch errors and the firmware's ring restart (front-end
// chapter, ring fetch: an error beat stops the ring, its head stays on the failed burst's
// first entry and an SQ fetch error event names the ring and that index; SQ_CTRL.STOPPED
// written 0 restarts it and the same entries are fetched again). On every ring, SLVERR and
// DECERR answer the fetch of chosen ring entries: one early, one twice in a row (the
// restarted fetch fails again), one just before the ring wraps. The firmware model restarts
// each stopped ring from its error interrupt handler. Traffic: programs and reads of
// fresh pages on dies of every channel, posted in batches (one doorbell per batch) so that
// the failed bursts carry several descriptors, wrapping every ring once.
// Checks: every stop is on a ring with a planted error inside the stopped burst
// (head <= index < head + PREFETCH, no wrap), the logged index equals the head, each ring
// stops exactly as often as its planted errors fire; every descriptor is dispatched to the
// scheduler exactly once between its submission and its completion (unit probe) and the
// dispatches of each ring follow its ring order (nothing lost, repeated or reordered);
// completions and data against the reference model.
class idn_test_sq_restart extends idn_test_base;
  localparam int unsigned NCMD = 76;  // per ring: more than the 64 entries, so each wraps
  localparam int unsigned BATCH = 6;
  typedef struct {
    int unsigned idx;
    logic [1:0]  resp;
    int unsigned count;
  } plant_t;
  plant_t plants[4][$];
  idn_cmd sent  [4][$];

  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.backpressure(80);
    env.set_watchdog(6_000_000);
  endfunction

  function void plant_errors();
    int unsigned n = 1 << env.cfg.sq_log2;
    for (int r = 0; r < 4; r++) begin
      plant_t p;
      p.idx   = 3 + r;
      p.resp  = IDN_AXI_SLVERR;
      p.count = 1;
      plants[r].push_back(p);
      p.idx   = 27 + 2 * r;
      p.resp  = IDN_AXI_DECERR;
      p.count = 2;
      plants[r].push_back(p);
      p.idx   = n - 2 - r % 2;
      p.resp  = (r % 2) ? IDN_AXI_DECERR : IDN_AXI_SLVERR;
      p.count = 1;
      plants[r].push_back(p);
      foreach (plants[r][k])
      env.mem.add_err(env.fw.sq_base[r] + 64 * plants[r][k].idx,
                      env.fw.sq_base[r] + 64 * plants[r][k].idx + 64, plants[r][k].resp, 1, 0,
                      plants[r][k].count);
    end
  endfunction

  // Ring r's traffic: program a fresh page, then (from the second command on) read the page
  // programmed before it; dies rotate over all channels, one block per ring.
  task feed(int unsigned r);
    int unsigned next_pg[int];
    idn_cmd last_pg = null;
    logic [1:0] planes = CFG.PLANES > 1 ? 2'b11 : 2'b01;
    for (int k = 0; k < NCMD; k++) begin
      idn_cmd c;
      int unsigned d = (k / 2 * DPC + r + k / (2 * NUM_CH)) % NUM_DIES;
      if (k % 2 == 0 || last_pg == null) begin
        if (!next_pg.exists(d)) next_pg[d] = 0;
        c = mk(IDN_OPC_PROGRAM, d, planes, 20 + r, next_pg[d], '0,
               (k % 3 == 0) ? CFG.T_MAX : CFG.T_MIN);
        next_pg[d]++;
        last_pg = c;
      end else begin
        c = mk(IDN_OPC_READ, last_pg.die, planes, last_pg.block, last_pg.page, '0, last_pg.t);
      end
      // A descriptor waiting for its doorbell holds a tag: ring it before waiting for one.
      if (env.fw.tag_free.size() == 0 && k % BATCH != 0) env.fw.doorbell(r);
      env.fw.get_tag(c);
      env.fw.submit(c, r, c.tag, (k % BATCH) == BATCH - 1 || k == NCMD - 1);
      sent[r].push_back(c);
      if (k % BATCH == BATCH - 1) env.wait_core($urandom_range(400, 0));
    end
  endtask

  function void check_stops();
    int unsigned n = 1 << env.cfg.sq_log2;
    int unsigned want[4], got[4];
    for (int r = 0; r < 4; r++) foreach (plants[r][k]) want[r] += plants[r][k].count;
    foreach (env.fw.sq_stops[i]) begin
      idn_fw::sq_stop_t s = env.fw.sq_stops[i];
      bit hit = 0;
      got[s.ring]++;
      foreach (plants[s.ring][k])
      if (plants[s.ring][k].idx >= s.head && plants[s.ring][k].idx < s.head + CFG.PREFETCH &&
          plants[s.ring][k].idx < n)
        hit = 1;
      if (!hit)
        idn_env_log::err("test", $sformatf(
                         "SQ%0d stopped at head %0d: no planted error in its burst", s.ring, s.head
                         ));
      if (s.log_idx >= 0 && s.log_idx != int'(s.head))
        idn_env_log::err(
            "test", $sformatf(
            "SQ%0d stopped at head %0d, error log names index %0d", s.ring, s.head, s.log_idx));
    end
    for (int r = 0; r < 4; r++) begin
      idn_env_log::info(
          "test", $sformatf(
          "SQ%0d: %0d stops and restarts (%0d planted fetch errors)", r, got[r], want[r]));
      if (got[r] != want[r])
        idn_env_log::err("test", $sformatf(
                         "SQ%0d: %0d stops, %0d planted fetch errors", r, got[r], want[r]));
    end
  endfunction

  // Dispatches (unit probe, commands accepted by the scheduler) of each command: exactly
  // one between its submission and its completion, in ring order per ring.
  function void check_dispatch();
    for (int r = 0; r < 4; r++) begin
      longint prev = -1;
      foreach (sent[r][k]) begin
        idn_cmd c = sent[r][k];
        int unsigned nd = 0;
        longint at = -1;
        foreach (idn_unit_probe::chev[j]) begin
          idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
          if (e.what != 2 || e.tag0 != c.tag || e.cyc < c.submit_cyc || e.cyc > c.cpl_cyc) continue;
          nd++;
          at = e.cyc;
        end
        if (nd != 1) idn_env_log::err("test", $sformatf("%s: dispatched %0d times", c.str(), nd));
        else if (at <= prev)
          idn_env_log::err("test", $sformatf(
                           "%s (SQ%0d entry %0d): dispatched before an earlier entry of its ring",
                           c.str(),
                           r,
                           c.ring_idx
                           ));
        if (nd == 1) prev = at;
      end
    end
  endfunction

  task body();
    fast_nand();
    idn_unit_probe::max_keep = 1_000_000;
    idn_unit_probe::chev.delete();
    env.sb.expect_err_irq = 1000;
    env.fw.sq_restart = 1;
    plant_errors();
    fork
      feed(0);
      feed(1);
      feed(2);
      feed(3);
    join
    env.fw.wait_idle(4_000_000);
    check_stops();
    check_dispatch();
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_SQ_FETCH_ERR])
      idn_env_log::err("test", "no error interrupt with SQ_FETCH_ERR");
  endtask
endclass

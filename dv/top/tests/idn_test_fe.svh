// idn_test_fe: rings, tags and interrupts at the top level. Submission rings of 16 entries
// and completion rings of 4, so the completion rings wrap many times (phase bit of every
// completion entry checked by the scoreboard, wraps counted by the coverage) and ring 0 of
// the submission rings wraps. A ring of 2^n entries holds at most 2^n - 1 descriptors
// (tail + 1 == head is full), so it must have more than PREFETCH entries for a fetch of
// PREFETCH descriptors to be possible: 16 entries against PREFETCH 8 (datacenter) or 4.
// * Descriptor prefetch: a doorbell with 15 entries on an empty ring gives fetch bursts of
//   PREFETCH descriptors and never more.
// * Weighted round-robin: weights 4, 3, 2, 1 (boot) or 7, 4, 2, 1 (datacenter), the four
//   rings pre-filled with fetch disabled, then enabled: the first sum-of-weights commands
//   dispatched come from the rings in the weight shares within one command per ring. Dispatch
//   serves the rings with a landed descriptor (front-end chapter), so the shares hold from
//   the first command only if the rings' fetches land in turn order, each before the turns
//   ahead of it end; during this phase the memory model answers with a fixed latency and in
//   order (with random latency and out-of-order data a ring whose fetch lands first takes a
//   second turn before a ring still waiting for its data, as the specification allows).
// * Tag reuse: a tag is resubmitted as soon as its completion is reaped, twenty times; no
//   TAG_BUSY, every command completes.
// * Busy tag: a descriptor reusing a running tag is consumed, TAG_BUSY is set in IRQ_STATUS
//   with ERR_LOG0/1 naming tag, ring and code 1; with the bit masked the error line stays
//   low, unmasking raises it, and a write of one clears the status and the line.
// * Completion interrupt coalescing: by count (three flagged completions raise CPL, two do
//   not: a 4-entry completion ring holds three unreaped entries) and by timeout (two
//   completions raise CPL after IRQ_COAL_TIMEOUT, not before).
class idn_test_fe extends idn_test_base;
  function new(idn_env env);
    super.new(env);
  endfunction

  virtual function void configure();
    env.cfg.sq_log2 = 4;
    env.cfg.cq_log2 = 2;
    env.set_watchdog(6_000_000);
  endfunction

  function idn_cmd small_cmd(int unsigned d);
    return mk(IDN_OPC_READ_STATUS, d, 2'b00, 0, 0);
  endfunction

  task prefetch_phase();
    idn_cmd c;
    int unsigned n0 = env.sb.n_fetch[0];
    // As many descriptors as the empty ring holds (and no more than the free tags).
    int unsigned n = env.fw.sq_n[0] - 1;
    if (n > CFG.NUM_TAGS - 1) n = CFG.NUM_TAGS - 1;
    env.sb.max_fetch_desc = 0;
    for (int j = 0; j < int'(n); j++) begin
      c = small_cmd(j % NUM_DIES);
      env.fw.submit(c, 0, -1, j == int'(n) - 1);
    end
    env.fw.wait_idle();
    idn_env_log::info("test", $sformatf(
                      "prefetch: %0d descriptors in %0d fetches, largest %0d",
                      n,
                      env.sb.n_fetch[0] - n0,
                      env.sb.max_fetch_desc
                      ));
    if (env.sb.max_fetch_desc != CFG.PREFETCH)
      idn_env_log::err(
          "test", $sformatf(
          "largest descriptor fetch %0d, PREFETCH %0d expected", env.sb.max_fetch_desc, CFG.PREFETCH
          ));
  endtask

  // Dispatch order of pre-filled rings: with fetch disabled every ring gets n descriptors
  // (read status, spread over the dies so that no die queue fills), then fetch is enabled.
  // The first sum(w) commands accepted by the scheduler (unit probe) must come from the rings
  // in the weight shares, within one command per ring (the rings' first fetches land a few
  // cycles apart). The block's fetch share follows its dispatch share, since fetches are
  // bounded by each ring's buffer space and buffers drain only through dispatch (front-end
  // chapter); with NUM_TAGS commands in the block, the top level cannot keep every ring
  // backlogged for a longer fetch-share window. The rings fetch in ring order (the fetch
  // arbiter's last turn, in the phase before, was ring 3's of weight 1) and, with a fixed
  // latency and in-order data, land in that order a burst apart (7 beats datacenter, 32
  // boot), sooner than the turns ahead of each ring end (weight times BPD + 4 cycles).
  task wrr_phase();
    int unsigned w[4];
    int unsigned got[4];
    int unsigned ring_of[int];
    int unsigned wsum = 0, n_per = 0, k = 0;
    if (CFG.NUM_TAGS >= 64) w = '{7, 4, 2, 1};
    else w = '{4, 3, 2, 1};
    foreach (w[r]) wsum += w[r];
    n_per = (CFG.NUM_TAGS / 4 < env.fw.sq_n[0] - 1) ? CFG.NUM_TAGS / 4 : env.fw.sq_n[0] - 1;
    if (n_per > w[0]) n_per = w[0];
    for (int r = 0; r < 4; r++) env.regs.write(env.regs.sq(r, idn_reg_model::SQ_WEIGHT), w[r]);
    env.fw.wait_idle();
    env.cfg.fixed_lat = 1;
    env.cfg.ooo = 0;
    env.regs.write(idn_reg_model::CTRL, env.regs.get(idn_reg_model::CTRL
                   ) & ~32'(1 << idn_reg_model::CTRL_EN));
    idn_unit_probe::chev.delete();
    for (int j = 0; j < int'(n_per); j++)
      for (int r = 0; r < 4; r++) begin
        idn_cmd c = small_cmd((4 * j + r) % NUM_DIES);
        env.fw.submit(c, r);
        ring_of[c.tag] = r;
      end
    env.regs.write(idn_reg_model::CTRL, env.regs.get(idn_reg_model::CTRL
                   ) | 32'(1 << idn_reg_model::CTRL_EN));
    env.fw.wait_idle();
    env.cfg.fixed_lat = 0;
    env.cfg.ooo = 1;
    foreach (got[r]) got[r] = 0;
    foreach (idn_unit_probe::chev[j]) begin
      idn_unit_probe::chev_t e = idn_unit_probe::chev[j];
      if (e.what != 2 || k >= wsum) continue;
      if (ring_of.exists(e.tag0)) got[ring_of[e.tag0]]++;
      k++;
    end
    for (int r = 0; r < 4; r++) begin
      int unsigned exp = (w[r] < n_per) ? w[r] : n_per;
      idn_env_log::info(
          "test", $sformatf(
          "WRR ring %0d weight %0d: %0d of the first %0d commands dispatched", r, w[r], got[r], wsum
          ));
      if (got[r] + 1 < exp || got[r] > exp + 1)
        idn_env_log::err("test", $sformatf(
                         "ring %0d (weight %0d): %0d of the first %0d commands, %0d expected",
                         r,
                         w[r],
                         got[r],
                         wsum,
                         exp
                         ));
    end
    for (int r = 0; r < 4; r++) env.regs.write(env.regs.sq(r, idn_reg_model::SQ_WEIGHT), 1);
  endtask

  task reuse_phase();
    idn_cmd c;
    int unsigned tg = 5;
    foreach (env.fw.tag_free[i]) if (env.fw.tag_free[i] == tg) env.fw.tag_free.delete(i);
    for (int k = 0; k < 20; k++) begin
      c = small_cmd(k % NUM_DIES);
      env.fw.submit(c, k % 4, tg);
      wait_done(c);
      env.cov.sample_event(idn_cov::EV_TAG_REUSE);  // reaped: submit the same tag again at once
      foreach (env.fw.tag_free[i]) if (env.fw.tag_free[i] == tg) env.fw.tag_free.delete(i);
    end
    env.fw.tag_free.push_back(tg);
  endtask

  task err_phase();
    idn_cmd busy, dup;
    logic [31:0] st, l0, l1;
    // Masked: the status bit is set, the line stays low.
    env.regs.write(idn_reg_model::IRQ_MASK, 32'h0000_0B01);  // TAG_BUSY masked
    env.set_die_times(4000, 12000, 40000);
    busy = mk(IDN_OPC_ERASE, 0, 2'b01, 150, 0);
    env.fw.submit(busy, 1);
    env.wait_core(500);
    env.sb.expect_err_irq++;
    dup = small_cmd(NUM_DIES - 1);
    env.fw.submit(dup, 1, busy.tag, 1, 0);
    env.wait_core(1500);
    env.regs.read(idn_reg_model::IRQ_STATUS, st);
    if (!st[idn_reg_model::IRQ_TAG_BUSY])
      idn_env_log::err("test", $sformatf("busy tag: IRQ_STATUS %08h without TAG_BUSY", st));
    if (env.evif.irq_err) idn_env_log::err("test", "error line high with TAG_BUSY masked");
    env.regs.read(idn_reg_model::ERR_LOG0, l0);
    env.regs.read(idn_reg_model::ERR_LOG1, l1);
    if (l0[7:0] != 8'(busy.tag) || l0[9:8] != 2'd1 || l1[7:0] != 8'd1)
      idn_env_log::err("test", $sformatf(
                       "busy tag %0d on ring 1: ERR_LOG0 %08h ERR_LOG1 %08h", busy.tag, l0, l1));
    // Unmasked: the line rises; the firmware's write of one clears status and line.
    env.fw.err_irq_seen = 0;
    env.regs.write(idn_reg_model::IRQ_MASK, 32'h0000_0F01);
    env.wait_core(400);
    if (!env.fw.err_irq_seen[idn_reg_model::IRQ_TAG_BUSY])
      idn_env_log::err("test", "unmasking TAG_BUSY did not raise the error interrupt");
    env.wait_core(200);
    env.regs.read(idn_reg_model::IRQ_STATUS, st);
    if (st[11:8] != 0 || env.evif.irq_err)
      idn_env_log::err("test", $sformatf(
                       "after the clear: IRQ_STATUS %08h, line %0d", st, env.evif.irq_err));
    wait_done(busy);
    fast_nand();
  endtask

  task coal_phase();
    idn_cmd c[$];
    longint t0, trise;
    int unsigned T = 3000;
    // By count: two flagged completions do not raise CPL, the third does.
    int unsigned b0;
    env.fw.stop_reaper = 1;
    env.wait_core(200);
    env.regs.write(idn_reg_model::IRQ_STATUS, 32'h1);
    env.regs.write(idn_reg_model::IRQ_COAL_COUNT, 3);
    env.regs.write(idn_reg_model::IRQ_COAL_TIMEOUT, 0);
    b0 = env.sb.irq_b_count;
    for (int j = 0; j < 2; j++) begin
      idn_cmd x = small_cmd(j % NUM_DIES);
      env.fw.submit(x, 2, -1, j == 1);
      c.push_back(x);
    end
    t0 = env.evif.ccyc;
    while (env.sb.irq_b_count < b0 + 2 && env.evif.ccyc - t0 < 200000) @(negedge env.evif.clk_core);
    env.wait_core(1000);
    if (env.evif.irq_cpl) idn_env_log::err("test", "CPL raised after 2 of 3 counted completions");
    c.push_back(small_cmd(0));
    env.fw.submit(c[2], 2);
    t0 = env.evif.ccyc;
    while (!env.evif.irq_cpl && env.evif.ccyc - t0 < 200000) @(negedge env.evif.clk_core);
    if (!env.evif.irq_cpl) idn_env_log::err("test", "CPL not raised by the third completion");
    else env.cov.sample_event(idn_cov::EV_COAL_COUNT);
    env.fw.stop_reaper = 0;
    env.fw.wait_idle();
    // By timeout: count 8, two completions, CPL after the timeout.
    env.fw.stop_reaper = 1;
    env.wait_core(200);
    env.regs.write(idn_reg_model::IRQ_COAL_COUNT, 8);
    env.regs.write(idn_reg_model::IRQ_COAL_TIMEOUT, T);
    env.regs.write(idn_reg_model::IRQ_STATUS, 32'h1);
    begin
      int unsigned b0 = env.sb.irq_b_count;
      longint tb;
      c.delete();
      for (int j = 0; j < 2; j++) begin
        idn_cmd x = small_cmd(j % NUM_DIES);
        env.fw.submit(x, 3, -1, j == 1);
        c.push_back(x);
      end
      while (env.sb.irq_b_count == b0) @(negedge env.evif.clk_host);
      tb = env.evif.hcyc;
      while (!env.evif.irq_cpl && env.evif.hcyc - tb < 20 * T) @(negedge env.evif.clk_host);
      trise = env.evif.hcyc - tb;
      idn_env_log::info("test", $sformatf(
                        "coalescing timeout %0d cycles: CPL %0d host cycles after the first %s",
                        T,
                        trise,
                        "completion's write response"
                        ));
      // Cycles of either clock: between T host cycles (minus the response path) and T core
      // cycles plus the synchronizer and register path.
      if (env.evif.irq_cpl) env.cov.sample_event(idn_cov::EV_COAL_TIMEOUT);
      if (!env.evif.irq_cpl || trise < 0.9 * T || trise > 1.25 * T * 1.1 + 200)
        idn_env_log::err("test", $sformatf(
                         "CPL %0d host cycles after the first completion, timeout %0d", trise, T));
    end
    env.regs.write(idn_reg_model::IRQ_COAL_COUNT, env.cfg.coal_count);
    env.regs.write(idn_reg_model::IRQ_COAL_TIMEOUT, env.cfg.coal_timeout);
    env.fw.stop_reaper = 0;
    env.fw.wait_idle();
  endtask

  task body();
    fast_nand();
    prefetch_phase();
    reuse_phase();
    wrr_phase();
    err_phase();
    coal_phase();
  endtask
endclass

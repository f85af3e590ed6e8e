// xprog_test: the tests of the XOR program-side cluster bench.
// Function: one test object per run, selected by +test=. It owns the slot and tag pools,
//   builds programs (plain, accumulating, parity) with random masks and scatter lists,
//   reserves their chains, marks a new command of the tag accepted before its fetch, frees
//   the chains of ready programs (the channel's role), releases the tag of a program that
//   ended in error before its reuse (the recovery engine's), arms directed aborts, poisons contexts
//   of the engine model, resets under traffic and waits for every program with a cycle
//   watchdog. Tests:
//   xprog_acc     accumulating and plain programs, back-pressure everywhere, no error;
//   xprog_par     parity programs among them, read-out unit traffic on the selector,
//                 poisoned contexts;
//   xprog_abort   directed: every abort phase (abort_e) for accumulating and parity
//                 programs, and AXI errors on the first, a middle and the last word;
//   xprog_credit  stream 0 stalled: the words reserved by accumulating sectors started reach
//                 the FIFO's XSECTS sectors and no more, then everything drains;
//   xprog_reset   reset under traffic (twice), then traffic again;
//   xprog_rdsel   the selector under contention: the read-out unit model keeps up to
//                 +rdo_out reads outstanding (default four: the owner FIFO full; one: as
//                 the read-out unit runs) while parity programs read, the engine's read port
//                 throttled; both requesters must wait and be served;
//   xprog_random  all of the above at random.
class xprog_test;
  virtual idn_xprog_if vif;
  string               name;
  string               test;
  xprog_sb             sb;
  xprog_env            env;
  int                  slot_pool                                                   [$];
  int                  tag_pool                                                    [$];
  bit                  recycled[int];
  longint unsigned     next_addr;
  longint unsigned     limit;
  int                  epoch;
  // knobs
  int unsigned         pct_acc;
  int unsigned         pct_par;
  int unsigned         rerr_pct;
  int unsigned         abort_pct;
  int unsigned         poison_pct;  // context reads that find the context poisoned
  int unsigned         gap_max;

  function new(virtual idn_xprog_if vif, string name, string test);
    this.vif  = vif;
    this.name = name;
    this.test = test;
    sb        = new(vif, name);
    env       = new(vif, sb);
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 500000;
    init_pools();
    pct_acc    = 60;
    pct_par    = 0;
    rerr_pct   = 0;
    abort_pct  = 0;
    poison_pct = 0;
    gap_max    = 30;
  endfunction

  function void init_pools();
    slot_pool.delete();
    tag_pool.delete();
    for (int s = 0; s < NSLOTS; s++) slot_pool.push_back(s);
    slot_pool.shuffle();
    for (int t = 0; t < NTAGS; t++) tag_pool.push_back(t);
    tag_pool.shuffle();
    next_addr = 64'h20_0000 + longint'($urandom_range(1023)) * UNIT;
  endfunction

  task idle(int unsigned n);
    repeat (n) @(negedge vif.clk);
  endtask

  // Scatter list of n units: one to eight segments, some across 4 KiB boundaries.
  function idn_sgl_t gen_sgl(int unsigned n_units);
    idn_sgl_t s;
    int unsigned left, nseg, minseg;
    s      = '0;
    minseg = (n_units + 63) / 64;
    nseg   = $urandom_range(IDN_SEGS, minseg);
    if (nseg > n_units) nseg = n_units;
    left = n_units;
    for (int j = 0; j < nseg; j++) begin
      int unsigned len, room;
      room = 64 * (nseg - j - 1);  // what the later segments can still take
      if (j == nseg - 1) len = left;
      else begin
        int unsigned lo, hi;
        lo = (left > room) ? left - room : 1;
        hi = left - (nseg - j - 1);
        if (hi > 64) hi = 64;
        len = $urandom_range(hi, lo);
      end
      next_addr += UNIT * $urandom_range(40, 1);
      if ($urandom_range(3) == 0) begin
        // Just below the next 4 KiB boundary, never backwards (no two segments overlap).
        longint unsigned b;
        b = ((next_addr >> 12) + 1) * 4096 - UNIT * $urandom_range(8, 1);
        if (b > next_addr) next_addr = b;
      end
      s.seg[j].addr = IDN_SEG_ADDR_W'(next_addr >> 6);
      s.seg[j].len  = IDN_SEG_LEN_W'(len);
      next_addr += longint'(len) * UNIT;
      left -= len;
    end
    return s;
  endfunction

  task get_slots(int n, output int s[$]);
    s.delete();
    while (!(slot_pool.size() >= n)) @(negedge vif.clk);
    repeat (n) s.push_back(slot_pool.pop_front());
  endtask

  task get_tag(output idn_tag_t tag);
    while (!(tag_pool.size() != 0)) @(negedge vif.clk);
    tag = idn_tag_t'(tag_pool.pop_front());
  endtask

  // Sector mask of the configuration's two planes (bit 16p + i), at most max_sect sectors.
  function idn_smask_t rand_mask(int unsigned max_sect);
    idn_smask_t  m;
    int unsigned n;
    int unsigned full;
    full = $urandom_range(3);
    do begin
      m = '0;
      n = 0;
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < SPP; i++) begin
          if (((full == 0) || ($urandom_range(1) == 1)) && (n < max_sect)) begin
            m[p*IDN_SPP_MAX+i] = 1'b1;
            n++;
          end
        end
      end
    end while (m == '0);
    return m;
  endfunction

  function kind_e rand_kind();
    int unsigned r;
    r = $urandom_range(99);
    if (r < pct_par) return K_PAR;
    if (r < pct_par + pct_acc) return K_ACC;
    return K_PLAIN;
  endfunction

  // One program: tag, chain, scatter list, error unit, acceptance of its command, fetch.
  task new_prog(kind_e kind, abort_e ab, int err_at, output int idx);
    idn_prog_fetch_t f;
    idn_sgl_t s;
    idn_tag_t tag;
    int slots[$];
    idn_smask_t m;
    int n;
    int unsigned my_epoch;
    my_epoch = epoch;
    m = rand_mask(NSLOTS / 2);
    n = $countones(m);
    get_tag(tag);
    get_slots(n, slots);
    f                      = '0;
    f.tag                  = tag;
    f.raw                  = 1'b0;
    f.head_slot            = idn_slot_t'(slots[0]);
    f.sect_mask            = m;
    f.t                    = idn_t_t'($urandom_range(CFG.T_MAX, CFG.T_MIN));
    f.die                  = IDN_DIE_W'($urandom_range(idn_num_dies(CFG) - 1));
    f.block                = IDN_BLOCK_W'($urandom());
    f.page                 = IDN_PAGE_W'($urandom());
    s                      = (kind == K_PAR) ? '0 : gen_sgl(n * SB / UNIT);
    s.sect_mask            = m;
    s.xctl.ctx             = 2'($urandom_range(NCTX - 1));
    s.xctl.xop             = (kind == K_ACC) ? 2'd1 : (kind == K_PAR) ? 2'd2 : 2'd0;
    idx                    = sb.add_prog(f, s, kind, slots);
    sb.progs[idx].abort_at = ab;
    if (ab == A_MID) sb.progs[idx].abort_n = $urandom_range(n * DATA_WORDS - 1, 1);
    if (kind != K_PAR && (err_at >= 0 || ($urandom_range(99) < rerr_pct))) begin
      bit ok;
      int unsigned w;
      w = (err_at >= 0) ? err_at : $urandom_range(n * DATA_WORDS - 1);
      if (w >= n * DATA_WORDS) w = n * DATA_WORDS - 1;
      sb.mark_err_unit(sb.progs[idx].host_addr(w / DATA_WORDS, w % DATA_WORDS, ok));
      sb.progs[idx].has_err_unit = 1'b1;
    end
    env.bm.link(slots);
    env.fe.sgl_of[tag] = s;
    env.fe.accept(tag);
    idle(2);
    if (ab == A_BEFORE) begin
      env.fe.abort(tag);
      idle(2);
    end
    if (my_epoch != epoch) begin
      // A reset came while the program was prepared: it is dropped like those in flight.
      sb.progs[idx].closed = 1'b1;
      recycled[idx]        = 1'b1;
      return;
    end
    if (ab != A_NONE && ab != A_BEFORE) env.fe.armed.push_back(idx);
    env.sch.q.push_back(idx);
  endtask

  // The channel's role: a ready program's slots are freed once its data is in the die; a
  // failed one's were freed by the DMA. Its tag is then free again.
  task recycler();
    forever begin
      @(negedge vif.clk);
      foreach (sb.progs[i]) begin
        if (sb.progs[i].closed && !recycled.exists(i)) begin
          recycled[i] = 1'b1;
          if (sb.progs[i].accepted && vif.rst_n) begin
            foreach (sb.progs[i].slots[k]) slot_pool.push_back(sb.progs[i].slots[k]);
            if (sb.progs[i].pulse_err == 0) tag_pool.push_back(sb.progs[i].f.tag);
            else begin
              fork
                automatic idn_tag_t tg = sb.progs[i].f.tag;
                automatic int unsigned ep = epoch;
                begin
                  env.sch.send_release(tg);
                  if (ep == epoch) tag_pool.push_back(tg);
                end
              join_none
            end
          end
        end
      end
    end
  endtask

  task abort_later(int idx);
    int unsigned my_epoch;
    my_epoch = epoch;
    idle($urandom_range(300));
    if (my_epoch == epoch && !sb.progs[idx].closed) env.fe.abort(sb.progs[idx].f.tag);
  endtask

  // n programs of random kinds; stops at a reset (epoch).
  task feed(int n);
    int unsigned my_epoch;
    my_epoch = epoch;
    for (int i = 0; i < n && my_epoch == epoch; i++) begin
      int idx;
      kind_e k;
      k = rand_kind();
      new_prog(k, A_NONE, -1, idx);
      if ($urandom_range(99) < abort_pct) begin
        fork
          automatic int j = idx;
          abort_later(j);
        join_none
      end
      idle($urandom_range(gap_max));
    end
  endtask

  // Context poison of the engine model, toggled at random while poison_pct is set.
  task poisoner();
    forever begin
      idle($urandom_range(400, 50));
      for (int c = 0; c < NCTX; c++) sb.ctx_poison[c] = ($urandom_range(99) < poison_pct);
    end
  endtask

  task wait_all();
    longint unsigned t0;
    t0 = vif.cycle;
    while ((sb.pending() != 0 || !env.sch.idle() || sb.s0_exp.size() != 0 ||
            sb.sweep_q.size() != 0 || env.rdo.busy()) &&
           (vif.cycle < t0 + limit)) begin
      @(negedge vif.clk);
    end
    if (vif.cycle >= t0 + limit) begin
      $display("%s: watchdog after %0d cycles, pending:", name, limit);
      sb.report_pending();
      sb.fail("cycle watchdog");
    end
  endtask

  task reset_dut(int unsigned cycles);
    epoch++;
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    env.sch.q.delete();
    env.fe.flush();
    idle(cycles);
    init_pools();
    foreach (sb.progs[i]) recycled[i] = 1'b1;
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    idle(3);
  endtask

  task run();
    env.idle_inputs();
    vif.rst_n = 1'b0;
    env.start();
    fork
      recycler();
    join_none
    idle(5);
    vif.rst_n = 1'b1;
    idle(5);
    case (test)
      "xprog_acc": begin
        env.set_bp(30, 30);
        pct_acc = 70;
        feed(40);
      end
      "xprog_par": begin
        env.set_bp(30, 30);
        env.rdo.rate = 5;
        pct_acc      = 40;
        pct_par      = 40;
        poison_pct   = 25;
        fork
          poisoner();
        join_none
        feed(40);
      end
      "xprog_abort":  run_abort();
      "xprog_credit": run_credit();
      "xprog_reset":  run_reset();
      "xprog_rdsel":  run_rdsel();
      "xprog_random": begin
        env.set_bp($urandom_range(50), $urandom_range(50));
        env.eng.s0_bp = $urandom_range(70);
        env.rdo.rate  = $urandom_range(10, 1);
        pct_acc       = 40;
        pct_par       = 30;
        rerr_pct      = 8;
        abort_pct     = 12;
        poison_pct    = 20;
        fork
          poisoner();
        join_none
        feed(60);
      end
      default: begin
        vif.test_done = 1'b1;
        $display("IDN-TEST FAIL %s: unknown test %s", name, test);
        $fatal(1, "unknown test");
      end
    endcase
    wait_all();
    finish();
  endtask

  // Directed aborts, one program at a time so that each phase is hit exactly: every phase
  // for accumulating and parity programs, each followed by a clean program of the same
  // kind; then AXI errors on the first, a middle and the last word.
  task run_abort();
    abort_e phases[$] = '{A_BEFORE, A_ACCEPT, A_TAKE, A_MID, A_LAST};
    kind_e  kinds [$] = '{K_ACC, K_PAR};
    env.set_bp(20, 20);
    env.rdo.rate = 3;
    foreach (kinds[i]) begin
      foreach (phases[j]) begin
        for (int rep = 0; rep < 3; rep++) begin
          int idx, idx2;
          if (phases[j] == A_LAST) env.codec.hold_done = 1'b1;
          new_prog(kinds[i], phases[j], -1, idx);
          if (phases[j] == A_LAST) begin
            while (!(sb.progs[idx].aborted || sb.progs[idx].closed)) @(negedge vif.clk);
            idle($urandom_range(5));
            env.codec.hold_done = 1'b0;
          end
          wait_all();
          if (!sb.progs[idx].aborted) begin
            sb.fail(
                $sformatf(
                "directed abort (%s) of %s never fired", abort_name(phases[j]), sb.progs[idx].name()
                ));
          end else if (sb.progs[idx].pulse_ok != 0) begin
            sb.fail(
                $sformatf(
                "%s aborted %s completed without error", sb.progs[idx].name(), abort_name(phases[j])
                ));
          end
          new_prog(kinds[i], A_NONE, -1, idx2);
          wait_all();
          if (sb.progs[idx2].pulse_ok == 0) begin
            sb.fail($sformatf("clean %s after an abort did not complete", sb.progs[idx2].name()));
          end
        end
      end
    end
    // AXI errors on the first, a middle and the last word of accumulating programs.
    for (int e = 0; e < 3; e++) begin
      int idx;
      new_prog(K_ACC, A_NONE, (e == 0) ? 0 : (e == 1) ? DATA_WORDS + 3 : 1 << 20, idx);
      wait_all();
      if (sb.progs[idx].pulse_err == 0)
        sb.fail($sformatf("%s: AXI error ignored", sb.progs[idx].name()));
    end
    // Random aborts among a stream of programs.
    pct_acc   = 50;
    pct_par   = 30;
    abort_pct = 40;
    rerr_pct  = 10;
    feed(30);
  endtask

  // Stream 0 stalled while accumulating programs queue up: the words reserved by the sectors
  // started (a read presented) and not streamed reach the FIFO's XSECTS sectors and no more.
  task run_credit();
    bit fed;
    env.set_bp(10, 10);
    pct_acc = 100;
    env.eng.s0_stall = 1'b1;
    fed = 1'b0;
    fork
      begin
        feed(12);
        fed = 1'b1;
      end
    join_none
    idle(4000);
    if (sb.max_open != XSECTS * DATA_WORDS) begin
      sb.fail($sformatf(
              "with stream 0 stalled %0d stream-0 words reserved, the FIFO holds %0d",
              sb.max_open,
              XSECTS * DATA_WORDS
              ));
    end
    env.eng.s0_stall = 1'b0;
    while (!fed) @(negedge vif.clk);
    wait_all();
    // Then short stalls among a stream of programs.
    pct_acc = 70;
    fork
      begin
        repeat (20) begin
          idle($urandom_range(600, 100));
          env.eng.s0_stall = 1'b1;
          idle($urandom_range(400, 50));
          env.eng.s0_stall = 1'b0;
        end
      end
    join_none
    feed(30);
  endtask

  // The selector under contention: both requesters waiting in the same cycles, the owner
  // FIFO full, beats routed to both.
  task run_rdsel();
    int unsigned rdo_out;
    if (!$value$plusargs("rdo_out=%d", rdo_out)) rdo_out = 4;
    env.set_bp(20, 20);
    env.eng.rd_bp   = 85;
    env.rdo.rate    = 100;
    env.rdo.max_out = rdo_out;
    pct_acc         = 10;
    pct_par         = 80;
    poison_pct      = 15;
    fork
      poisoner();
    join_none
    feed(60);
    while (sb.pending() != 0 && vif.cycle < limit) @(negedge vif.clk);
    env.rdo.rate = 0;
    if (sb.n_both_wait == 0 || sb.max_q == 0) begin
      sb.fail("the selector was never contended");
    end
    // The read-out unit's reads and the fill's one fill the owner FIFO up to its depth.
    if (sb.max_q < ((rdo_out + 1 < RDSEL_DEPTH) ? rdo_out + 1 : RDSEL_DEPTH)) begin
      sb.fail(
          $sformatf(
          "at most %0d context reads outstanding (%0d and the fill's allowed)", sb.max_q, rdo_out));
    end
  endtask

  // Reset under traffic twice (programs of every kind in flight), then clean traffic.
  task run_reset();
    env.set_bp(20, 20);
    env.rdo.rate = 5;
    pct_acc      = 50;
    pct_par      = 30;
    for (int r = 0; r < 2; r++) begin
      fork
        feed(20);
      join_none
      idle($urandom_range(3000, 800));
      reset_dut(8);
    end
    feed(20);
  endtask

  task finish();
    sb.final_checks();
    $display("%s: %0d programs (%0d ready, %0d in error), %0d aborts", name, sb.progs.size(),
             sb.n_ok, sb.n_err, sb.n_aborts);
    $display("%s: %0d stream-0 words, %0d end words, %0d poisons, %0d fill words", name, sb.n_s0,
             sb.n_end, sb.n_poison, sb.n_fill_words);
    $display("%s: most stream-0 words reserved %0d (FIFO %0d)", name, sb.max_open,
             XSECTS * DATA_WORDS);
    $display("%s: context reads %0d (read-out unit) / %0d (fill), %0d poisoned, %0d at most %s",
             name, sb.n_sweeps[0], sb.n_sweeps[1], sb.n_sweep_poison, sb.max_q, "outstanding");
    $display("%s: %0d cycles both requesters waited, longest wait %0d grants", name,
             sb.n_both_wait, sb.max_rs_wait);
    vif.test_done = 1'b1;
    if (sb.errors == 0) $display("IDN-TEST PASS %s", name);
    else begin
      $display("IDN-TEST FAIL %s: %0d errors, first at %s", name, sb.errors, sb.first_err);
      $fatal(1, "test failed");
    end
    $finish;
  endtask
endclass

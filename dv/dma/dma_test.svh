// dma_test: the tests of the DMA bench.
// Function: one test object per run, selected by +test=. It owns the slot and tag pools,
//   builds scatter lists (one to eight segments, odd lengths, segments across 4 KiB
//   boundaries, lists ended early by a zero length with garbage after it), reserves slot
//   chains, feeds program fetches and deliveries, injects AXI errors and aborts, frees the
//   chains of ready programs (the channel's role), resets under traffic, waits for every
//   command with a cycle watchdog and runs the scoreboard's end checks.
//   A tag aborted or with a write error is released (stop_end) before reuse; back on RELEASED.
//   Tests: dma_prog, dma_dlv, dma_sgl, dma_err, dma_abort, dma_random, dma_reset, dma_tput
//   and dma_tput_prog (delivery and fetch throughput; +lat=N host latency, +chk_out=1 the
//   outstanding limit), dma_stop (abort before a fetch; a delivery queued after its tag's
//   error drained), dma_relq (a waiting release holds no other delivery), dma_accept (fetch
//   of an aborted idle tag after its new command's acceptance), dma_xor (accumulating and
//   accumulate-only deliveries against the slot images), dma_xor_err (the same with write
//   errors and aborts: early-ended streams, poisons, cancel), dma_drain_edge (one DRAINED
//   per error episode at the retire's edge), dma_cb (copyback re-encode and discard
//   fetches: dma_test_cb).
class dma_test;
  typedef enum int {
    SGL_SIMPLE,
    SGL_RAND,
    SGL_ODD8,
    SGL_TERM,
    SGL_MAX,
    SGL_ANY
  } sgl_mode_e;

  virtual idn_dma_if vif;
  string             name;
  string             test;
  dma_sb             sb;
  dma_env            env;
  int                slot_pool                                                              [$];
  int                tag_pool                                                               [$];
  dma_rcmd           rcmds                                                                  [$];
  longint unsigned   next_addr;
  int                epoch;
  int                feeders;
  longint unsigned   limit;
  semaphore          abort_lock;
  // knobs
  int unsigned       raw_pct;
  int unsigned       erased_pct;
  int unsigned       rerr_pct;
  int unsigned       werr_pct;
  int unsigned       abort_pct;
  int unsigned       gap_max;
  int unsigned       max_reads;
  int unsigned       full_pct;
  sgl_mode_e         sgl_mode;
  int unsigned       chan_free_pct;
  int unsigned       plane_sel;  // 0 random, else the plane mask
  int unsigned       xor_pct;  // reads whose sectors accumulate (XOR), half accumulate-only
  int unsigned       cb_pct;  // programs that are copyback fetches (re-encode)
  int unsigned       discard_pct;  // copyback fetches that discard

  function new(virtual idn_dma_if vif, string name, string test);
    this.vif   = vif;
    this.name  = name;
    this.test  = test;
    sb         = new(vif, name);
    env        = new(vif, sb);
    abort_lock = new(1);
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 400000;
    init_pools();
    raw_pct       = 0;
    erased_pct    = 0;
    rerr_pct      = 0;
    werr_pct      = 0;
    abort_pct     = 0;
    gap_max       = 20;
    max_reads     = 4;
    full_pct      = 30;
    sgl_mode      = SGL_ANY;
    chan_free_pct = 20;
    plane_sel     = 0;
    cb_pct        = 0;
    discard_pct   = 0;
  endfunction

  function void init_pools();
    slot_pool.delete();
    tag_pool.delete();
    for (int s = 0; s < CFG.BUF_SECTORS; s++) slot_pool.push_back(s);
    for (int t = 0; t < CFG.NUM_TAGS; t++) tag_pool.push_back(t);
    slot_pool.shuffle();
    tag_pool.shuffle();
    rcmds.delete();
    next_addr = 64'h10_0000 + longint'($urandom_range(1023)) * UNIT;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Scatter lists
  // ---------------------------------------------------------------------------------------
  function longint unsigned place(int unsigned len);
    longint unsigned a;
    int unsigned r;
    r = $urandom_range(99);
    if (r < 55) begin
      a = next_addr + UNIT * $urandom_range(6, 1);
    end else if (r < 85) begin
      // The segment crosses a 4 KiB boundary.
      longint unsigned b;
      b = (next_addr / IDN_AXI_4K + 2) * IDN_AXI_4K;
      a = b - UNIT * $urandom_range(len, 1);
    end else if (r < 97) begin
      a = next_addr + longint'($urandom_range(1 << 16, 1)) * IDN_AXI_4K + UNIT * $urandom_range(63);
    end else begin
      // High host addresses (bit 46).
      a = next_addr + UNIT;
      if (a < (64'h1 << 46)) a = (64'h1 << 46) + longint'($urandom_range(1 << 20)) * UNIT;
    end
    next_addr = a + len * UNIT;
    return a;
  endfunction

  function idn_sgl_t gen_sgl(int unsigned n_units, sgl_mode_e mode);
    idn_sgl_t s;
    int unsigned len[IDN_SEGS];
    int unsigned n;
    int unsigned nmin;
    int unsigned rem;
    bit garbage;
    s    = '0;
    nmin = (n_units + SEG_MAX - 1) / SEG_MAX;
    if (mode == SGL_ANY) mode = sgl_mode_e'($urandom_range(SGL_MAX));
    if ((mode == SGL_ODD8) && (n_units > IDN_SEGS * (SEG_MAX - 1))) mode = SGL_RAND;
    foreach (len[j]) len[j] = 0;
    case (mode)
      SGL_SIMPLE: n = $urandom_range(3, 1);
      SGL_ODD8: n = IDN_SEGS;
      SGL_MAX: n = nmin;
      default: n = $urandom_range(IDN_SEGS, nmin);
    endcase
    if (n < nmin) n = nmin;
    if (n > n_units) n = n_units;
    if (mode == SGL_ODD8) begin
      int unsigned sum;
      sum = 0;
      for (int j = 0; j < n; j++) begin
        len[j] = 2 * $urandom_range(4) + 1;
        sum += len[j];
      end
      while (sum < n_units) begin
        int j;
        j = $urandom_range(n - 1);
        if (len[j] + 2 <= SEG_MAX - 1) begin
          len[j] += 2;
          sum += 2;
        end
      end
    end else if (mode == SGL_MAX) begin
      rem = n_units;
      for (int j = 0; j < n; j++) begin
        len[j] = (rem > SEG_MAX) ? SEG_MAX : rem;
        rem -= len[j];
      end
    end else begin
      for (int j = 0; j < n; j++) len[j] = 1;
      rem = n_units - n;
      while (rem > 0) begin
        int j;
        int unsigned add;
        j   = $urandom_range(n - 1);
        add = $urandom_range(24, 1);
        if (add > rem) add = rem;
        if (add > SEG_MAX - len[j]) add = SEG_MAX - len[j];
        len[j] += add;
        rem -= add;
      end
    end
    // Some lists cover more than the sectors need.
    if (($urandom_range(1) == 1) && (len[n-1] < SEG_MAX)) begin
      len[n-1] += $urandom_range(SEG_MAX - len[n-1] > 5 ? 5 : SEG_MAX - len[n-1]);
    end
    for (int j = 0; j < n; j++) begin
      longint unsigned a;
      a             = place(len[j]);
      s.seg[j].len  = IDN_SEG_LEN_W'(len[j]);
      s.seg[j].addr = IDN_SEG_ADDR_W'(a >> 6);
    end
    // Segments from the first zero length on count as empty: put garbage after it.
    garbage = (mode == SGL_TERM) || ((mode == SGL_RAND) && ($urandom_range(1) == 1));
    for (int j = n; j < IDN_SEGS; j++) begin
      if (garbage) begin
        s.seg[j].len  = (j == n) ? '0 : IDN_SEG_LEN_W'($urandom_range(SEG_MAX, 1));
        s.seg[j].addr = IDN_SEG_ADDR_W'({$urandom(), $urandom()});
      end
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------------------
  function int unsigned rand_t();
    int unsigned r;
    r = $urandom_range(9);
    if (r == 0) return CFG.T_MIN;
    if (r == 1) return CFG.T_MAX;
    return $urandom_range(CFG.T_MAX, CFG.T_MIN);
  endfunction

  // Sector mask in descriptor form (bit 16p + i), within the unit count one list can hold.
  function idn_smask_t rand_mask(bit raw, int unsigned t);
    idn_smask_t  m;
    int unsigned per;
    int unsigned max_sec;
    int unsigned planes;
    per     = stride_bytes(raw, t) / UNIT;
    max_sec = (IDN_SEGS * SEG_MAX) / per;
    if (raw && (max_sec > 8)) max_sec = 8;
    if (max_sec > CFG.BUF_SECTORS / 2) max_sec = CFG.BUF_SECTORS / 2;
    planes = (plane_sel != 0) ? plane_sel : $urandom_range(3, 1);
    do begin
      m = '0;
      for (int p = 0; p < CFG.PLANES; p++) begin
        if (planes[p]) begin
          bit full;
          full = ($urandom_range(99) < full_pct);
          for (int i = 0; i < SPP; i++) begin
            if (full || ($urandom_range(1) == 1)) m[p*IDN_SPP_MAX+i] = 1'b1;
          end
        end
      end
      while (popcount(
          m
      ) > max_sec) begin
        int unsigned b;
        b = $urandom_range(IDN_SMASK_W - 1);
        m[b] = 1'b0;
      end
    end while (m == '0);
    return m;
  endfunction

  task get_slots(int n, output int s[$]);
    int ep;
    ep = epoch;
    s.delete();
    while (slot_pool.size() < n) begin
      @(negedge vif.clk);
      if (ep != epoch) return;
    end
    for (int i = 0; i < n; i++) s.push_back(slot_pool.pop_front());
  endtask

  task get_tag(output idn_tag_t tag);
    int ep;
    ep = epoch;
    while (tag_pool.size() == 0) begin
      @(negedge vif.clk);
      if (ep != epoch) return;
    end
    tag = idn_tag_t'(tag_pool.pop_front());
  endtask

  // One program: tag, slot chain, scatter list; optionally one error unit in its data.
  task new_prog(bit raw, int unsigned t, idn_smask_t mask, sgl_mode_e mode, bit rerr,
                output int idx);
    idn_prog_fetch_t f;
    idn_sgl_t s;
    int slots[$];
    int ep;
    int n;
    idx = -1;
    ep  = epoch;
    n   = popcount(mask);
    f   = '0;
    get_tag(f.tag);
    if (ep != epoch) return;
    get_slots(n, slots);
    if (ep != epoch) return;
    f.raw       = raw;
    f.head_slot = idn_slot_t'(slots[0]);
    f.sect_mask = mask;
    f.t         = idn_t_t'(t);
    f.die       = IDN_DIE_W'($urandom_range(idn_num_dies(CFG) - 1));
    f.block     = IDN_BLOCK_W'($urandom());
    f.page      = IDN_PAGE_W'($urandom());
    s           = gen_sgl(n * stride_bytes(raw, t) / UNIT, mode);
    s.sect_mask = mask;
    idx         = sb.add_prog(f, s, slots);
    if (rerr) begin
      dma_prog_rec r;
      int unsigned k;
      longint unsigned o;
      bit ok;
      r = sb.progs[idx];
      k = $urandom_range(r.nsec - 1);
      o = longint'(k) * r.stride + $urandom_range(r.mbytes - 1);
      sb.hm.set_err(sb.sgl_addr(s, o, ok));
      r.expect_err = 1'b1;
    end
    env.psrc.q.push_back(idx);
  endtask

  // One copyback program fetch (copyback chapter, DMA): reenc, and discard for a failed
  // source read; its chain holds the corrected sectors (no scatter list, no host data). The
  // fetch names the destination's die, block, page and t.
  task new_cb(bit discard, int unsigned t, idn_smask_t mask, output int idx);
    idn_prog_fetch_t f;
    idn_sgl_t s;
    int slots[$];
    int ep;
    idx = -1;
    ep  = epoch;
    f   = '0;
    get_tag(f.tag);
    if (ep != epoch) return;
    get_slots(popcount(mask), slots);
    if (ep != epoch) return;
    f.head_slot = idn_slot_t'(slots[0]);
    f.sect_mask = mask;
    f.t         = idn_t_t'(t);
    f.die       = IDN_DIE_W'($urandom_range(idn_num_dies(CFG) - 1));
    f.block     = IDN_BLOCK_W'($urandom());
    f.page      = IDN_PAGE_W'($urandom());
    f.reenc     = 1'b1;
    f.discard   = discard;
    s           = '0;
    s.sect_mask = mask;
    idx         = sb.add_prog(f, s, slots);
    env.psrc.q.push_back(idx);
  endtask

  task new_rcmd(bit raw, int unsigned t, idn_smask_t mask, sgl_mode_e mode, bit werr,
                output dma_rcmd rc);
    int ep;
    ep = epoch;
    rc = new();
    get_tag(rc.tag);
    if (ep != epoch) return;
    rc.raw           = raw;
    rc.t             = t;
    rc.sgl           = gen_sgl(popcount(mask) * stride_bytes(raw, t) / UNIT, mode);
    rc.sgl.sect_mask = mask;
    rc.abort_at      = -1;
    if (!raw && ($urandom_range(99) < xor_pct)) begin
      rc.sgl.xctl.ctx = 2'($urandom_range(3));
      rc.sgl.xctl.xop = ($urandom_range(1) == 0) ? 2'd1 : 2'd2;
    end
    for (int b = 0; b < IDN_SMASK_W; b++) if (mask[b]) rc.sects.push_back(dense_of_bit(b));
    rc.sects.shuffle();
    // A retried read delivers a subset of its sectors.
    if (($urandom_range(9) == 0) && (rc.sects.size() > 1)) begin
      rc.sects = rc.sects[0:$urandom_range(rc.sects.size()-1)];
    end
    if (werr) begin
      int unsigned k;
      longint unsigned o;
      bit ok;
      k = popcount_below(mask, bit_of_dense(rc.sects[$urandom_range(rc.sects.size()-1)]));
      o = longint'(k) * stride_bytes(raw, t) + $urandom_range(move_bytes(raw, t) - 1);
      sb.hm.set_err(sb.sgl_addr(rc.sgl, o, ok));
      rc.err = 1'b1;
    end
    rcmds.push_back(rc);
  endtask

  task send_dlv(dma_rcmd rc);
    idn_deliver_t d;
    buf_word_t img[$];
    int slots[$];
    int ep;
    int idx;
    ep = epoch;
    get_slots(1, slots);
    if (ep != epoch) return;
    for (int w = 0; w < SLOT_WORDS; w++) begin
      buf_word_t x;
      for (int i = 0; i < CFG.AXI_DW / 32; i++) x[i*32+:32] = $urandom();
      img.push_back(x);
    end
    d.slot   = idn_slot_t'(slots[0]);
    d.tag    = rc.tag;
    d.sect   = idn_sect_t'(rc.sects.pop_front());
    d.erased = !rc.raw && ($urandom_range(99) < erased_pct);
    d.raw    = rc.raw;
    d.t      = idn_t_t'(rc.raw ? rc.t : rand_t());
    // The recovery engine marks the accumulate's final sector.
    d.xlast  = (rc.sgl.xctl.xop != 0) && (rc.sects.size() == 0);
    env.bm.fill(slots[0], img);
    idx = sb.add_dlv(d, rc.sgl, img);
    rc.dlv_idx.push_back(idx);
    env.dsrc.q.push_back(idx);
  endtask

  task idle(int unsigned n);
    repeat (n) @(negedge vif.clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Feeders (each returns when the epoch changes: a reset under traffic)
  // ---------------------------------------------------------------------------------------
  task abort_prog_later(int idx);
    int ep;
    dma_prog_rec r;
    ep = epoch;
    r  = sb.progs[idx];
    while (!r.accepted) begin
      @(negedge vif.clk);
      if (ep != epoch) return;
    end
    idle($urandom_range(400));
    if ((ep != epoch) || r.closed) return;
    abort_lock.get();
    if (ep == epoch) env.abort(r.f.tag);
    abort_lock.put();
  endtask

  task feed_progs(int n);
    int ep;
    ep = epoch;
    feeders++;
    for (int i = 0; i < n; i++) begin
      bit raw;
      int unsigned t;
      int idx;
      raw = ($urandom_range(99) < raw_pct);
      t   = rand_t();
      if ((cb_pct != 0) && ($urandom_range(99) < cb_pct)) begin
        new_cb(($urandom_range(99) < discard_pct), t, rand_mask(1'b0, t), idx);
      end else begin
        new_prog(raw, t, rand_mask(raw, t), sgl_mode, ($urandom_range(99) < rerr_pct), idx);
      end
      if (ep != epoch) return;
      if ($urandom_range(99) < abort_pct) begin
        fork
          abort_prog_later(idx);
        join_none
      end
      idle($urandom_range(gap_max));
      if (ep != epoch) return;
    end
    feeders--;
  endtask

  task abort_rcmd(dma_rcmd rc);
    int ep;
    ep = epoch;
    foreach (rc.dlv_idx[i]) begin
      while (!sb.dlvs[rc.dlv_idx[i]].accepted) begin
        @(negedge vif.clk);
        if (ep != epoch) return;
      end
    end
    idle($urandom_range(30));
    abort_lock.get();
    if (ep == epoch) env.abort(rc.tag);
    abort_lock.put();
  endtask

  task feed_reads(int n);
    int ep;
    int made;
    dma_rcmd act[$];
    ep   = epoch;
    made = 0;
    feeders++;
    while ((made < n) || (act.size() != 0)) begin
      int i;
      dma_rcmd rc;
      if ((made < n) && (act.size() < max_reads)) begin
        bit raw;
        int unsigned t;
        raw = ($urandom_range(99) < raw_pct);
        t   = rand_t();
        new_rcmd(raw, t, rand_mask(raw, t), sgl_mode, ($urandom_range(99) < werr_pct), rc);
        if (ep != epoch) return;
        if ($urandom_range(99) < abort_pct) rc.abort_at = $urandom_range(rc.sects.size() - 1);
        act.push_back(rc);
        made++;
      end
      i  = $urandom_range(act.size() - 1);
      rc = act[i];
      // The recovery engine stops delivering a tag after its AXI_ERR event.
      if (sb.dlv_axierr.exists(rc.tag)) rc.stop = 1'b1;
      if (rc.feeding() && (rc.abort_at == rc.dlv_idx.size())) begin
        rc.stop = 1'b1;
        fork
          abort_rcmd(rc);
        join_none
      end
      if (rc.feeding()) send_dlv(rc);
      if (ep != epoch) return;
      if (!rc.feeding()) act.delete(i);
      idle($urandom_range(gap_max));
      if (ep != epoch) return;
    end
    feeders--;
  endtask

  // Frees the chains of ready programs (the channel's role) and recycles slots and tags.
  task recycler();
    forever begin
      @(negedge vif.clk);
      foreach (sb.progs[i]) begin
        dma_prog_rec r;
        r = sb.progs[i];
        if (!r.closed || r.tag_rel) continue;
        if (r.pulse_ok == 1) begin
          if ($urandom_range(99) >= chan_free_pct) continue;
          sb.channel_free(r.idx);
        end
        r.tag_rel = 1'b1;
        give_tag(r.f.tag);
      end
      while (sb.freed_slots.size() != 0) slot_pool.push_back(sb.freed_slots.pop_front());
      foreach (rcmds[i]) begin
        dma_rcmd rc;
        bit done;
        rc = rcmds[i];
        if (rc.released || rc.feeding()) continue;
        done = 1'b1;
        foreach (rc.dlv_idx[j]) if (!sb.dlv_resolved(sb.dlvs[rc.dlv_idx[j]])) done = 1'b0;
        foreach (rc.dlv_idx[j]) if (!sb.dlvs[rc.dlv_idx[j]].presented) done = 1'b0;
        if (!done) continue;
        sb.release_dlv_tag(rc.tag);
        rc.released = 1'b1;
        give_tag(rc.tag);
      end
      while (sb.released_q.size() != 0) tag_pool.push_back(sb.released_q.pop_front());
    end
  endtask

  // A command's tag goes back to the pool, through a release if it was stopped.
  function void give_tag(idn_tag_t tag);
    if (sb.need_rel.exists(tag)) begin
      sb.need_rel.delete(tag);
      env.dsrc.q.push_back(-1 - int'(tag));
    end else begin
      tag_pool.push_back(tag);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------------------
  task reset_dut(int unsigned cycles);
    #2;
    vif.rst_n = 1'b0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  task wait_all();
    while (!((feeders == 0) && env.psrc.idle() && env.dsrc.idle() && sb.all_done())) begin
      @(negedge vif.clk);
      if (vif.cycle >= limit) begin
        sb.fail($sformatf(
                "watchdog: not finished after %0d cycles (%0d feeders running)%s",
                limit,
                feeders,
                sb.pending()
                ));
        finish();
      end
    end
  endtask

  task finish();
    idle(200);
    sb.final_check();
    vif.test_done = 1'b1;
    if (sb.errors != 0) begin
      $display("IDN-TEST FAIL %s: %0d errors, first at %s", name, sb.errors, sb.first_err);
      $fatal(1, "test failed");
    end
    $display("IDN-TEST PASS %s", name);
    $finish;
  endtask

  task batch(int n_prog, int n_read);
    feeders = 0;
    fork
      feed_progs(n_prog);
      feed_reads(n_read);
    join_none
    #1;
    wait_all();
  endtask

  function void summary();
    int np;
    int nd;
    np = 0;
    nd = 0;
    foreach (sb.progs[i]) if (sb.progs[i].presented) np++;
    foreach (sb.dlvs[i]) if (sb.dlvs[i].presented) nd++;
    $display("%s: %0d programs, %0d deliveries, %0d encode jobs, %0d frees, %0d sgl lookups", name,
             np, nd, sb.n_enc, sb.n_free, env.sgl.n_req);
  endfunction

  task run();
    env.idle_inputs();
    vif.rst_n = 1'b1;
    env.start();
    fork
      recycler();
    join_none
    reset_dut(5);
    idle(5);
    case (test)
      "dma_prog": begin
        env.set_bp(30, 30);
        raw_pct = 25;
        batch(16, 0);
      end
      "dma_dlv": begin
        env.set_bp(30, 30);
        raw_pct    = 20;
        erased_pct = 20;
        batch(0, 10);
      end
      "dma_sgl": begin
        env.set_bp(20, 20);
        raw_pct  = 20;
        sgl_mode = SGL_ODD8;
        batch(6, 6);
        sgl_mode = SGL_TERM;
        batch(4, 4);
        sgl_mode = SGL_MAX;
        batch(3, 3);
      end
      "dma_err": begin
        env.set_bp(20, 20);
        rerr_pct = 50;
        werr_pct = 50;
        raw_pct  = 10;
        batch(10, 10);
        busy_tag_error(1'b0);
      end
      "dma_abort": begin
        env.set_bp(20, 20);
        abort_pct = 60;
        raw_pct   = 10;
        batch(10, 10);
        busy_tag_error(1'b1);
      end
      "dma_random": begin
        env.set_bp($urandom_range(60), $urandom_range(60));
        raw_pct    = 15;
        erased_pct = 15;
        rerr_pct   = 8;
        werr_pct   = 8;
        abort_pct  = 8;
        gap_max    = 40;
        batch(60, 60);
      end
      "dma_reset": run_reset();
      "dma_stop": begin
        env.set_bp(20, 20);
        run_stop();
      end
      "dma_relq": begin
        env.set_bp(0, 0);
        run_relq();
      end
      "dma_accept": begin
        env.set_bp(20, 20);
        run_accept();
      end
      "dma_xor": begin
        // Accumulating and accumulate-only deliveries among plain ones, erased sectors,
        // back-pressure on every port and on the XOR stream; no error.
        env.set_bp(30, 30);
        env.x_bp   = 40;
        erased_pct = 20;
        xor_pct    = 60;
        batch(4, 24);
        begin
          int unsigned nxo;
          nxo = 0;
          foreach (sb.dlvs[i]) if (sb.dlvs[i].xonly) nxo++;
          if (sb.n_xwords == 0 || sb.n_xlast == 0 || nxo == 0) begin
            sb.fail("no XOR stream word, final sector or accumulate-only delivery");
          end
          $display("%s: %0d XOR stream words, %0d final sectors, %0d accumulate-only", name,
                   sb.n_xwords, sb.n_xlast, nxo);
        end
      end
      "dma_xor_err": begin
        // The same with write errors and aborts: streams of deliveries in error end early,
        // each accumulating delivery that retires without DELIVERED poisons its context.
        env.set_bp(20, 20);
        env.x_bp   = 40;
        erased_pct = 10;
        xor_pct    = 70;
        werr_pct   = 25;
        abort_pct  = 35;
        // 120 reads: a final sector that ends in error before its last word (the cancel) is
        // rare; 60 reads gave none on this seed once retires waited for the stream FIFO.
        batch(4, 120);
        begin
          int unsigned nc;
          nc = 0;
          foreach (sb.xpoisons[i]) if (sb.xpoisons[i].cancel) nc++;
          $display("%s: %0d XOR stream words, %0d final sectors, %0d poisons (%0d cancel)",
                   name, sb.n_xwords, sb.n_xlast, sb.xpoisons.size(), nc);
          if (sb.xpoisons.size() == 0 || nc == 0) sb.fail("no XOR poison or no cancel");
        end
      end
      "dma_cb": run_cb();
      "dma_tput": run_tput_dlv();
      "dma_tput_prog": run_tput_prog();
      "dma_drain_edge": run_drain_edge();
      default: begin
        vif.test_done = 1'b1;
        $display("IDN-TEST FAIL %s: unknown test %s", name, test);
        $fatal(1, "unknown test");
      end
    endcase
    summary();
    finish();
  endtask

  // Directed: one tag's sectors delivered back to back while write data is throttled, so
  // the write-data job FIFO is full and pieces wait to be presented; then an error response
  // on the first delivered sector (use_abort = 0) or an abort of the tag just after its third
  // scatter-list lookup. No entry of the tag may present a piece after that.
  task busy_tag_error(bit use_abort);
    dma_rcmd rc;
    idn_smask_t m;
    int unsigned saved;
    saved = env.wr.dat_bp;
    env.wr.dat_bp = 85;
    m = '0;
    for (int p = 0; p < CFG.PLANES; p++) for (int i = 0; i < SPP; i++) m[p*IDN_SPP_MAX+i] = 1'b1;
    if (popcount(m) > IDN_SPP_MAX) m[IDN_SMASK_W-1:IDN_SPP_MAX] = '0;
    new_rcmd(1'b0, CFG.T_MAX, m, SGL_RAND, 1'b0, rc);
    rc.sects.delete();
    for (int b = 0; b < IDN_SMASK_W; b++) if (m[b]) rc.sects.push_back(dense_of_bit(b));
    if (!use_abort) begin
      bit ok;
      int unsigned k;
      k = popcount_below(m, bit_of_dense(rc.sects[0]));
      sb.hm.set_err(sb.sgl_addr(rc.sgl, longint'(k) * SB, ok));
      rc.err = 1'b1;
    end
    if (use_abort) begin
      int n0;
      n0 = sb.sgl_count.exists(rc.tag) ? sb.sgl_count[rc.tag] : 0;
      fork
        begin
          while (rc.feeding()) send_dlv(rc);
        end
        begin
          while (!sb.sgl_count.exists(rc.tag) || (sb.sgl_count[rc.tag] < n0 + 3)) idle(1);
          idle(3);
          rc.stop = 1'b1;
          abort_lock.get();
          env.abort(rc.tag);
          abort_lock.put();
        end
      join
    end else begin
      while (rc.sects.size() != 0) send_dlv(rc);
    end
    rc.stop = 1'b1;
    wait_all();
    env.wr.dat_bp = saved;
  endtask

  // Directed (DMA chapter, Stop state and release): a program whose tag is aborted while it
  // waits for its slots (before the fetch) fetches nothing, frees its chain and ends with
  // prog_ready_err and DRAINED; after the release a new program of that tag is fetched. A
  // delivery of a tag whose write error has already drained is not written. A program of a
  // tag whose abort found no command is fetched normally once its new command is accepted.
  task run_stop();
    int idx;
    int idx2;
    idn_tag_t tag;
    dma_rcmd rc;
    idn_smask_t m;
    bit ok;
    env.psrc.gap_pct = 100;  // hold the fetch back
    new_prog(1'b0, rand_t(), rand_mask(1'b0, CFG.T_MAX), SGL_RAND, 1'b0, idx);
    tag = sb.progs[idx].f.tag;
    idle(5);
    abort_lock.get();
    env.abort(tag);
    abort_lock.put();
    idle(20);
    env.psrc.gap_pct = 0;
    wait_all();
    if ((sb.progs[idx].pulse_err != 1) || (sb.progs[idx].ev_drained != 1) ||
        (sb.progs[idx].frees != sb.progs[idx].nsec)) begin
      sb.fail($sformatf(
              "%s aborted before its fetch: pulse_err %0d, DRAINED %0d, %0d frees",
              sb.progs[idx].name(),
              sb.progs[idx].pulse_err,
              sb.progs[idx].ev_drained,
              sb.progs[idx].frees
              ));
    end
    // Reuse the tag at once after its release.
    while (!(tag inside {tag_pool})) idle(1);
    foreach (tag_pool[i])
      if (tag_pool[i] == int'(tag)) begin
        tag_pool.delete(i);
        break;
      end
    tag_pool.push_front(tag);
    new_prog(1'b0, rand_t(), rand_mask(1'b0, CFG.T_MAX), SGL_RAND, 1'b0, idx2);
    wait_all();
    if (sb.progs[idx2].f.tag != tag) sb.fail("bench: the tag was not reused");
    if (sb.progs[idx2].pulse_ok != 1) begin
      sb.fail($sformatf("%s after the release did not complete normally", sb.progs[idx2].name()));
    end
    // A write error on the first sector; once it has drained, a second sector of the tag.
    m = '0;
    for (int i = 0; i < SPP; i++) m[i] = 1'b1;
    new_rcmd(1'b0, CFG.T_MAX, m, SGL_SIMPLE, 1'b0, rc);
    rc.sects.delete();
    for (int b = 0; b < IDN_SMASK_W; b++) if (m[b]) rc.sects.push_back(dense_of_bit(b));
    sb.hm.set_err(sb.sgl_addr(
                  rc.sgl, longint'(popcount_below(m, bit_of_dense(rc.sects[0]))) * SB, ok));
    rc.err = 1'b1;
    send_dlv(rc);
    while (!sb.dlv_drained.exists(rc.tag)) idle(1);
    idle(10);
    send_dlv(rc);
    rc.stop = 1'b1;
    wait_all();
    begin
      dma_dlv_rec d;
      d = sb.dlvs[rc.dlv_idx[1]];
      if (d.delivered || (d.wr_reqs != 0) || !d.must_fail) begin
        sb.fail($sformatf(
                "%s accepted after its tag's error drained: delivered %0d, %0d %s",
                d.name(),
                d.delivered,
                d.wr_reqs,
                "write requests"
                ));
      end
    end
    // An abort of a tag with no command, then the acceptance of a new command of the tag:
    // a program of the tag presented right after it is fetched normally.
    wait_all();
    get_tag(tag);
    abort_lock.get();
    env.abort(tag);
    abort_lock.put();
    env.accept(tag);
    tag_pool.push_front(tag);
    new_prog(1'b0, rand_t(), rand_mask(1'b0, CFG.T_MAX), SGL_RAND, 1'b0, idx);
    wait_all();
    if (sb.progs[idx].f.tag != tag) sb.fail("bench: the aborted idle tag was not reused");
    if (sb.progs[idx].pulse_ok != 1) begin
      sb.fail($sformatf(
              "%s after an abort of its idle tag and a new acceptance did not %s",
              sb.progs[idx].name(),
              "complete normally"
              ));
    end
  endtask

  // Directed (DMA chapter, Stop state and release): an abort of a tag with no command, the
  // front end's acceptance of a new command of the tag in the next cycle, and the program
  // fetch of that command presented in the cycle after the acceptance (the earliest a
  // scheduler could present it) and taken then: the acceptance ended the stop, so the
  // program is fetched normally (k = 0). Then an abort in the very cycle of the acceptance
  // (k = 1): the stop applies to the new command, so its fetch, presented in the next cycle,
  // starts in error (nothing fetched, the chain freed, prog_ready_err and DRAINED); the tag is
  // released before it is used again.
  task run_accept();
    int idx;
    idn_tag_t tag;
    for (int k = 0; k < 2; k++) begin
      wait_all();
      get_tag(tag);
      env.psrc.gap_pct = 100;  // hold the fetch until the cycle after the acceptance
      tag_pool.push_front(tag);
      new_prog(1'b0, rand_t(), rand_mask(1'b0, CFG.T_MAX), SGL_RAND, 1'b0, idx);
      if (sb.progs[idx].f.tag != tag) sb.fail("bench: the aborted idle tag was not reused");
      idle(4);
      #1;
      abort_lock.get();
      // Abort at the next falling edge; the acceptance one edge later (k = 0) or at the same
      // edge (k = 1); the source presents one edge after the acceptance.
      fork
        env.abort(tag);
        begin
          if (k == 0) @(negedge vif.clk);
          #1;
          env.accept(tag);
        end
        begin
          @(negedge vif.clk);
          if (k == 0) @(negedge vif.clk);
          #1;
          env.psrc.gap_pct = 0;
        end
      join
      abort_lock.put();
      wait_all();
      if (k == 0) begin
        if (sb.progs[idx].pulse_ok != 1) begin
          sb.fail($sformatf(
                  "%s fetched in the cycle after the acceptance of its command (its tag's %s",
                  sb.progs[idx].name(),
                  "abort found no command) did not complete normally"
                  ));
        end
      end else begin
        if ((sb.progs[idx].pulse_err != 1) || (sb.progs[idx].ev_drained != 1) ||
            (sb.progs[idx].frees != sb.progs[idx].nsec)) begin
          sb.fail($sformatf(
                  "%s aborted in the cycle of its acceptance: pulse_err %0d, DRAINED %0d, %0d %s",
                  sb.progs[idx].name(),
                  sb.progs[idx].pulse_err,
                  sb.progs[idx].ev_drained,
                  sb.progs[idx].frees,
                  "frees"
                  ));
        end
        while (!(tag inside {tag_pool})) idle(1);
      end
      if (sb.progs[idx].acc_cycle != sb.accept_cyc + 1) begin
        sb.fail($sformatf(
                "bench: the fetch was taken in cycle %0d, the acceptance was in cycle %0d",
                sb.progs[idx].acc_cycle,
                sb.accept_cyc
                ));
      end
    end
  endtask

  // Directed (DMA chapter, Stop state and release): a read of three sectors is aborted
  // while its writes are throttled, and its release is sent at once, before its entries
  // have drained (the recovery engine sends it behind its last delivery, not after
  // DRAINED). The deliveries of a second command queued behind the release are taken, and
  // complete, while the release still waits for its RELEASED; the first tag's RELEASED
  // follows its entries as the scoreboard checks.
  task run_relq();
    dma_rcmd a, b;
    idn_smask_t m;
    int unsigned saved;
    bit seen;
    longint unsigned t0;
    saved = env.wr.dat_bp;
    env.wr.dat_bp = 95;
    m = '0;
    for (int i = 0; i < 3; i++) m[i] = 1'b1;
    new_rcmd(1'b0, CFG.T_MAX, m, SGL_SIMPLE, 1'b0, a);
    a.sects.delete();
    for (int j = 0; j < IDN_SMASK_W; j++) if (m[j]) a.sects.push_back(dense_of_bit(j));
    while (a.sects.size() != 0) send_dlv(a);
    foreach (a.dlv_idx[i]) while (!sb.dlvs[a.dlv_idx[i]].accepted) idle(1);
    idle(5);
    a.stop = 1'b1;
    abort_lock.get();
    env.abort(a.tag);
    abort_lock.put();
    // The release now, as the recovery engine sends it (the tag returns on RELEASED).
    a.released = 1'b1;
    sb.need_rel.delete(a.tag);
    env.dsrc.q.push_back(-1 - int'(a.tag));
    new_rcmd(1'b0, CFG.T_MAX, m, SGL_SIMPLE, 1'b0, b);
    b.sects.delete();
    for (int j = 0; j < IDN_SMASK_W; j++) if (m[j]) b.sects.push_back(dense_of_bit(j));
    while (b.sects.size() != 0) send_dlv(b);
    seen = 1'b0;
    t0   = vif.cycle;
    while (!seen && (vif.cycle - t0 < 20000)) begin
      idle(1);
      if (sb.dlvs[b.dlv_idx[0]].accepted) begin
        seen = 1'b1;
        if (!sb.rel_pend.exists(a.tag))
          sb.fail($sformatf(
                  "%s taken only after the release of tag %0d was answered",
                  sb.dlvs[b.dlv_idx[0]].name(),
                  a.tag
                  ));
      end
    end
    if (!seen) sb.fail("delivery behind a release never taken");
    env.wr.dat_bp = saved;
    wait_all();
  endtask

  // Reset asserted between clock edges under program, delivery, error and abort traffic,
  // then a clean batch that must complete with every check.
  task run_reset();
    env.set_bp(25, 25);
    raw_pct    = 15;
    erased_pct = 15;
    rerr_pct   = 10;
    werr_pct   = 10;
    abort_pct  = 10;
    feeders    = 0;
    fork
      feed_progs(40);
      feed_reads(40);
    join_none
    idle($urandom_range(4000, 1500));
    #3;
    vif.rst_n = 1'b0;
    epoch++;
    idle(4);
    env.flush_sources();
    sb.clear();
    init_pools();
    feeders = 0;
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    idle(10);
    rerr_pct  = 0;
    werr_pct  = 0;
    abort_pct = 0;
    batch(8, 8);
  endtask

  // Host latency of the throughput tests (fixed, read data and write responses):
  // +lat=N, 100 cycles unless given. +chk_out=1 also requires the outstanding requests to
  // reach the master's limit (DMA chapter, Throughput: one entry per AXI ID, so whole pages
  // keep every ID busy when the latency is long).
  function int unsigned tput_lat();
    int unsigned lat = 100;
    void'($value$plusargs("lat=%d", lat));
    return lat;
  endfunction

  function void chk_out(string what, int unsigned got, int unsigned lim);
    int unsigned on = 0;
    void'($value$plusargs("chk_out=%d", on));
    $display("IDN-MEASURE %s %s: at most %0d outstanding (limit %0d)", name, what, got, lim);
    if (on != 0 && got != lim) begin
      sb.fail($sformatf("%0d %s outstanding at most, %0d expected", got, what, lim));
    end
  endfunction

  // Delivery throughput, datacenter: fixed write latency (100 cycles, or +lat), no
  // back-pressure, eight reads (two-plane 16 KiB pages) delivered interleaved as by eight
  // channels.
  task run_tput_dlv();
    real bpc;
    real target;
    longint unsigned cyc;
    int unsigned lat = tput_lat();
    env.set_bp(0, 0);
    env.set_lat(lat, lat);
    max_reads = 8;
    full_pct  = 100;
    plane_sel = 3;
    gap_max   = 0;
    sgl_mode  = SGL_MAX;
    feeders   = 0;
    fork
      feed_reads(8);
    join_none
    #1;
    wait_all();
    cyc    = sb.last_dlv_ev - sb.first_dlv_acc + 1;
    bpc    = real'(sb.dlv_bytes) / real'(cyc);
    // Eight channels at PHY_BEATS bytes per cycle of sector areas, of which S / A(40) is
    // data: the delivery rate the DMA must not limit.
    target = real'(CFG.NUM_CH * CFG.PHY_BEATS) * real'(SB) / real'(area_bytes(40));
    $display("IDN-MEASURE %s delivery: %0d bytes in %0d cycles = %.2f bytes/cycle %s %.2f %s%0d",
             name, sb.dlv_bytes, cyc, bpc, "(target", target,
             "= 8 channels x 4 B/cycle x S/A(40); requirement 26); write latency ", lat);
    if (bpc < target) begin
      sb.fail($sformatf("delivery throughput %.2f bytes/cycle below the target %.2f", bpc, target));
    end
    chk_out("writes", env.wr.max_out, MAX_WR_OUT);
  endtask

  // Program fetch throughput, datacenter: fixed read latency (100 cycles, or +lat), two-plane
  // 16 KiB programs, encode done 140 cycles after the job (one sector at 8 bytes per cycle).
  task run_tput_prog();
    real bpc;
    longint unsigned cyc;
    int unsigned lat = tput_lat();
    env.set_bp(0, 0);
    env.set_lat(lat, lat);
    env.codec.lat_min = 140;
    env.codec.lat_max = 140;
    chan_free_pct     = 100;
    full_pct          = 100;
    plane_sel         = 3;
    gap_max           = 0;
    sgl_mode          = SGL_MAX;
    feeders           = 0;
    fork
      feed_progs(12);
    join_none
    #1;
    wait_all();
    cyc = sb.last_prog_beat - sb.first_prog_beat + 1;
    bpc = real'(sb.prog_beats * WB) / real'(cyc);
    $display("IDN-MEASURE %s program fetch: %0d bytes in %0d cycles = %.2f bytes/cycle %s%0d", name,
             sb.prog_beats * WB, cyc, bpc, "(target 24, the requirement); read latency ", lat);
    if (bpc < 24.0) sb.fail($sformatf("program fetch throughput %.2f bytes/cycle below 24", bpc));
    chk_out("reads", env.rd.max_out, MAX_RD_OUT);
  endtask
  `include "dma_drain_edge.svh"
  `include "dma_test_cb.svh"
endclass

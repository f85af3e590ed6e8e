// sched_mem: models of the buffer manager's reservation and release ports and of the DMA's
// program fetch. Reservations are accepted with random back-pressure and answered after a
// random delay with a fresh head slot; a fetch is accepted with random back-pressure and its
// data reported ready (prog_ready pulse) after a random delay, or, for a share of the
// fetches, reported failed (prog_ready with err: the scheduler must drop the program with a
// CUT). With +pool=1 the model keeps the slot pool of the specification (BUF_SECTORS slots,
// the program quota limited to BUF_SECTORS - MAX_RD): it reports the free count and the
// program room, fails a reservation presented that does not fit them (the port must never
// hold one), frees a read's chain when its data output has run (the DMA frees the slots of
// the sectors it delivers) and a program's at its OP_DONE, TIMEOUT, CUT or failed fetch,
// expects the release of the chain of a read that timed out (or of a retry attempt ended by
// the timeout of its set features, holding a chain no sector landed in), and at the end finds
// every slot free; a read issued on a released chain fails. Copyback fetches (reenc) move no
// host data: a re-encode is answered with prog_ready after a random latency (up to
// REENC_MAX), in error when the tag was aborted before the answer (the DMA's stop state); a
// discard is answered at once in error; both error answers free the chain. A copyback's
// chain is freed only by its program's end (OP_DONE, TIMEOUT, CUT after issue) or by such an
// error answer, never at its read's data output or by a chain release (a release of a
// program-class chain fails).
class sched_mem;
  virtual idn_sched_if #(.NCH(CFG.NUM_CH), .ND(NUM_DIES)) vif;
  sched_sb                                                sb;
  sched_cfg                                               cfg;
  int                                                     now;
  bit                                                     rsp_pend;
  int                                                     rsp_due;
  int                                                     next_head;
  int                                                     ready_tag  [                       $];
  int                                                     ready_due  [                       $];
  bit                                                     ready_err  [                       $];
  int                                                     n_ferr;
  int                                                     n_rel;
  int                                                     pool_free;
  int                                                     prog_held;
  int                                                     r_cnt      [1 << idn_pkg::IDN_SLOT_W];
  bit                                                     r_prog     [1 << idn_pkg::IDN_SLOT_W];
  bit                                                     r_live     [1 << idn_pkg::IDN_SLOT_W];
  bit                                                     r_rel      [1 << idn_pkg::IDN_SLOT_W];
  longint                                                 r_t        [1 << idn_pkg::IDN_SLOT_W];
  int                                                     free_head  [                       $];
  int                                                     free_due   [                       $];
  // +free_gap: a read's slots freed one by one (due cycle of each), at most one per cycle.
  int                                                     sfree_due  [                       $];
  // Directed: abort this tag in the cycle the port takes the next program-class request.
  int                                                     take_abort;

  // Releases allowed for retry attempts ended by their set features' timeout before their
  // re-read was issued: one release per attempt, of one of the chains it may hold (rel_cand:
  // the attempt's number and a chain); rel_open: the attempt's release not yet seen.
  typedef struct {
    int id;
    int h;
  } rel_cand_t;
  rel_cand_t rel_cand      [$];
  bit        rel_open[int];
  int        n_rel_att;
  int        n_rel_att_rel;

  function new(
  virtual idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) v,
  sched_sb s,
  sched_cfg c);
    vif = v;
    sb = s;
    cfg = c;
    n_ferr = 0;
    n_rel = 0;
    n_rel_att = 0;
    n_rel_att_rel = 0;
    take_abort = -1;
    reset();
  endfunction

  function void reset();
    now = 0;
    rsp_pend = 0;
    next_head = 0;
    ready_tag.delete();
    ready_due.delete();
    ready_err.delete();
    pool_free = CFG.BUF_SECTORS;
    prog_held = 0;
    foreach (r_live[i]) begin
      r_live[i] = 0;
      r_rel[i]  = 0;
    end
    free_head.delete();
    free_due.delete();
    sfree_due.delete();
    rel_cand.delete();
    rel_open.delete();
  endfunction

  function int quota_eff();
    int q = sb.ctl.prog_quota;
    return (q > CFG.BUF_SECTORS - MAX_RD) ? CFG.BUF_SECTORS - MAX_RD : q;
  endfunction

  function bit fits(int cnt, bit prog);
    return (cnt <= pool_free) && (!prog || (prog_held + cnt <= quota_eff()));
  endfunction

  // A chain is given back after a short random delay (DMA write response or program confirm);
  // with +free_gap a read's chain slot by slot, free_gap cycles apart (the DMA delivering its
  // sectors one by one; the buffer manager takes one free per cycle).
  function void free_later(int h);
    int d0;
    if (!cfg.pool || !r_live[h]) return;
    r_live[h] = 0;
    d0 = now + $urandom_range(1, 20);
    if (cfg.free_gap != 0 && !r_prog[h]) begin
      for (int i = 0; i < r_cnt[h]; i++) sfree_due.push_back(d0 + i * cfg.free_gap);
      return;
    end
    free_head.push_back(h);
    free_due.push_back(d0);
  endfunction

  // A read's data output ran (channel model): the DMA frees its chain once delivered.
  function void land(idn_pkg::idn_op_t op);
    int tg = op.tag[0];
    if (sb.tags[tg].cb) return;
    if (sb.tags[tg].rd_head_v) free_later(sb.tags[tg].rd_head);
  endfunction

  // Channel events: programs free their chain when they end; a read that timed out (before
  // its data output) is released by the scheduler.
  function void snoop_events();
    for (int c = 0; c < CFG.NUM_CH; c++) begin
      if (vif.op_ev_valid[c]) begin
        idn_pkg::idn_op_ev_t e = vif.op_ev[c];
        for (int k = 0; k < 2; k++) begin
          int tg = e.tag[k];
          if (sb.tags[tg].cb) begin
            // A copyback's chain belongs to its program: never released.
            if (e.kind == idn_pkg::IDN_NOP_PROGRAM && sb.tags[tg].fetched &&
                (e.ev == idn_pkg::IDN_EV_OP_DONE || e.ev == idn_pkg::IDN_EV_TIMEOUT))
              free_later(sb.tags[tg].fetch_head);
            continue;
          end
          if (e.kind == idn_pkg::IDN_NOP_READ && sb.tags[tg].rd_head_v) begin
            int h = sb.tags[tg].rd_head;
            if (e.ev == idn_pkg::IDN_EV_TIMEOUT && r_live[h]) r_rel[h] = 1;
          end
          // A retry attempt whose set features times out while it holds the chain of a
          // re-read that a channel reset cut (no data landed) ends there: its chain is
          // released too.
          if (k == 0 && e.kind == idn_pkg::IDN_NOP_SET_FEAT && e.ev == idn_pkg::IDN_EV_TIMEOUT &&
              sb.tags[tg].rd_head_v) begin
            int h = sb.tags[tg].rd_head;
            if (r_live[h]) r_rel[h] = 1;
          end
          // The same holds for the chain granted to the attempt when a channel reset came
          // before its re-read was issued: the level is set again after the reset, and if that
          // set features times out the attempt ends holding a chain that no operation carried
          // (no sector landed), which the die releases. The bench does not see which die a
          // read-class grant went to, so the attempt may release one chain among those that
          // can be its own: read class, live, of the attempt's sector count, granted since
          // its request was taken and carried by no operation. One release per such attempt;
          // a chain of another entry released in its place is read later (a read on a
          // released chain fails) or leaves the attempt's own chain held (the end check).
          if (k == 0 && e.kind == idn_pkg::IDN_NOP_SET_FEAT && e.ev == idn_pkg::IDN_EV_TIMEOUT &&
              cfg.pool && sb.tags[tg].busy && sb.tags[tg].in_retry && !sb.tags[tg].rt_final &&
              !sb.tags[tg].rt_rd_iss)
            allow_attempt_release(tg);
          if (e.kind == idn_pkg::IDN_NOP_PROGRAM && sb.tags[tg].fetched &&
              (e.ev == idn_pkg::IDN_EV_OP_DONE || e.ev == idn_pkg::IDN_EV_TIMEOUT))
            free_later(sb.tags[tg].fetch_head);
        end
      end
    end
  endfunction

  // A retry attempt of tag tg ended before its re-read was issued (see snoop_events).
  function void allow_attempt_release(int tg);
    int n = 0;
    int cnt = sb.cnt1(sb.tags[tg].rt_mask);
    foreach (r_live[h]) begin
      if (r_live[h] && !r_prog[h] && sb.res[h].valid && sb.res[h].user == -1 && r_cnt[h] == cnt &&
          r_t[h] >= sb.tags[tg].rt_acc_t) begin
        rel_cand.push_back('{id: n_rel_att, h: h});
        n++;
      end
    end
    sb.tr($sformatf("attempt of tag %0d ended by its set features' timeout: %0d chains", tg, n));
    if (n != 0) rel_open[n_rel_att] = 1;
    n_rel_att++;
  endfunction

  // A release of chain h allowed for an attempt ended before its re-read (the chain still
  // carried by no operation): takes that attempt's one release.
  function bit take_attempt_release(int h);
    int id = -1;
    if (sb.res[h].user != -1) return 0;
    foreach (rel_cand[i]) begin
      if (id < 0 && rel_cand[i].h == h && rel_open.exists(rel_cand[i].id)) id = rel_cand[i].id;
    end
    if (id < 0) return 0;
    rel_open.delete(id);
    n_rel_att_rel++;
    for (int i = rel_cand.size() - 1; i >= 0; i--) begin
      if (rel_cand[i].id == id || rel_cand[i].h == h) rel_cand.delete(i);
    end
    return 1;
  endfunction

  // Programs cut by a channel reset give their slots back (recovery-side CUT).
  function void on_cut(int tg, idn_pkg::idn_nop_e kind);
    if (sb.tags[tg].cb && kind == idn_pkg::IDN_NOP_PROGRAM && sb.tags[tg].fetched)
      free_later(sb.tags[tg].fetch_head);
    if (sb.tags[tg].cmd.kind == idn_pkg::IDN_NOP_PROGRAM && sb.tags[tg].fetched)
      free_later(sb.tags[tg].fetch_head);
  endfunction

  function void check_end();
    if (!cfg.pool) return;
    if (pool_free != CFG.BUF_SECTORS || prog_held != 0)
      sb.fail($sformatf("slots not all back: %0d free, %0d program slots held", pool_free, prog_held
              ));
  endfunction

  function void step();
    int rdy_i;
    bit rdy;
    now++;
    // Progress report of the slot pool, for telling a long wait from a stall.
    if (cfg.pool && (now % 20000 == 0))
      $display(
          "sched_mem: cycle %0d: %0d program reservations, %0d free, %0d program slots held",
          now,
          sb.n_pg_res,
          pool_free,
          prog_held
      );
    snoop_events();
    begin
      int k = -1;
      foreach (sfree_due[i]) if (k < 0 && sfree_due[i] <= now) k = i;
      if (k >= 0) begin
        sfree_due.delete(k);
        pool_free++;
      end
    end
    while (free_head.size() != 0 && free_due[0] <= now) begin
      int h = free_head.pop_front();
      void'(free_due.pop_front());
      pool_free += r_cnt[h];
      if (r_prog[h]) prog_held -= r_cnt[h];
    end
    // The port never holds a request that the pool cannot grant now.
    if (cfg.pool && vif.res_req_valid && !fits(vif.res_req.count, vif.res_req.prog))
      sb.fail($sformatf(
              "reservation of %0d (prog %0d) presented with %0d free, %0d program slots held",
              vif.res_req.count,
              vif.res_req.prog,
              pool_free,
              prog_held
              ));
    // Reservation port.
    if (vif.res_req_valid && vif.res_req_ready) begin
      if (rsp_pend) sb.fail("second reservation before the response");
      // With copybacks only, no read-class reservation exists (re-reads reserve nothing).
      if (cfg.cb_pct == 100 && !vif.res_req.prog)
        sb.fail("read-class reservation while only copybacks run");
      rsp_pend = 1;
      rsp_due  = now + $urandom_range(1, 8);
      sb.reservation(next_head, vif.res_req.count, vif.res_req.prog);
      r_cnt[next_head]  = vif.res_req.count;
      r_prog[next_head] = vif.res_req.prog;
      r_live[next_head] = 1;
      r_rel[next_head]  = 0;
      r_t[next_head]    = $time;
      if (cfg.pool) begin
        pool_free -= vif.res_req.count;
        if (vif.res_req.prog) prog_held += vif.res_req.count;
      end
    end
    // Release port: only the chain of a read that timed out, whole.
    if (vif.res_rel_valid && vif.res_rel_ready) begin
      int h = vif.res_rel.head_slot;
      n_rel++;
      if (!sb.res[h].valid || sb.res[h].prog || sb.res[h].cnt != vif.res_rel.count)
        sb.fail($sformatf("release of %0d slots at %0d: no such read chain", vif.res_rel.count, h));
      if (cfg.pool) begin
        if (!r_live[h] || !(r_rel[h] || take_attempt_release(h)))
          sb.fail($sformatf("release of chain %0d that did not time out or is already free", h));
        r_rel[h] = 0;
        free_later(h);
        // No operation may carry a released chain again.
        sb.res[h].valid = 0;
      end
    end
    vif.res_rel_ready <= ($urandom_range(0, 99) < 70);
    if (cfg.pool) begin
      vif.buf_free <= (idn_pkg::IDN_SLOT_W + 1)'(pool_free);
      vif.buf_prog_room <= (idn_pkg::IDN_SLOT_W + 1)'((quota_eff() > prog_held) ?
                                                       quota_eff() - prog_held : 0);
    end else begin
      vif.buf_free      <= '1;
      vif.buf_prog_room <= '1;
    end
    if (vif.res_rsp_valid && vif.res_rsp_ready) begin
      rsp_pend  = 0;
      next_head = (next_head + 1) % (1 << idn_pkg::IDN_SLOT_W);
    end
    vif.res_rsp_valid <= rsp_pend && (now >= rsp_due) && !(vif.res_rsp_valid && vif.res_rsp_ready);
    vif.res_rsp.head_slot <= idn_pkg::idn_slot_t'(next_head);
    if (vif.res_rsp_valid && vif.res_rsp_ready) vif.res_rsp_valid <= 1'b0;
    rdy = !rsp_pend && ($urandom_range(0, 99) < 60) && !(vif.res_req_valid && vif.res_req_ready);
    // Directed abort at the take: ready stays low until a program-class request is presented;
    // a request presented stays until taken, so with ready driven now it is taken in the next
    // cycle, together with the abort.
    if (take_abort >= 0)
      rdy = !rsp_pend && vif.res_req_valid && vif.res_req.prog &&
          !(vif.res_req_valid && vif.res_req_ready);
    vif.res_req_ready <= rdy;
    if (take_abort >= 0 && rdy) begin
      vif.abort_valid <= 1'b1;
      vif.abort_tag   <= idn_pkg::idn_tag_t'(take_abort);
      sb.tags[take_abort].aborted = 1;
      sb.n_abort++;
      take_abort = -1;
    end
    // Program fetches.
    if (vif.prog_fetch_valid && vif.prog_fetch_ready) begin
      sb.fetch(vif.prog_fetch);
      ready_tag.push_back(vif.prog_fetch.tag);
      if (sb.tags[vif.prog_fetch.tag].cb) begin
        // Discard: the chain freed and answered at once; re-encode: the encode jobs' time.
        bit d = vif.prog_fetch.discard;
        ready_due.push_back(now + (d ? $urandom_range(2, 20) : $urandom_range(20, REENC_MAX)));
        ready_err.push_back(d);
      end else begin
        ready_due.push_back(now + $urandom_range(10, FETCH_MAX));
        // No draw without failures, so the other tests keep their random stream.
        ready_err.push_back((cfg.ferr_pct != 0) && ($urandom_range(0, 999) < cfg.ferr_pct));
      end
    end
    vif.prog_fetch_ready <= ($urandom_range(0, 99) < 70);
    vif.prog_ready_valid <= 1'b0;
    vif.prog_ready_err   <= 1'b0;
    // The oldest answer if due; in the copyback tests the first answer that is due (a
    // re-encode may take longer than a later fetch).
    rdy_i = (ready_due.size() != 0 && ready_due[0] <= now) ? 0 : -1;
    if (cfg.cb_on()) foreach (ready_due[i]) if (rdy_i < 0 && ready_due[i] <= now) rdy_i = i;
    if (rdy_i >= 0) begin
      int t = ready_tag[rdy_i];
      bit e = ready_err[rdy_i];
      ready_tag.delete(rdy_i);
      ready_err.delete(rdy_i);
      ready_due.delete(rdy_i);
      // A copyback aborted before the re-encode's end: the DMA answers in error.
      if (sb.tags[t].cb) e = e || sb.tags[t].aborted;
      vif.prog_ready_valid <= 1'b1;
      sb.tr($sformatf("prog_ready tag %0d err %0d", t, e));
      vif.prog_ready_err <= e;
      vif.prog_ready_tag <= idn_pkg::idn_tag_t'(t);
      if (e && sb.tags[t].cb) begin
        sb.tags[t].p_expect_cut = 1;
        free_later(sb.tags[t].fetch_head);
      end else if (e) begin
        sb.tags[t].expect_cut = 1;
        n_ferr++;
        // The DMA frees the chain of a failed fetch.
        free_later(sb.tags[t].fetch_head);
      end else begin
        sb.tags[t].prog_ready = 1;
      end
    end
  endfunction
endclass

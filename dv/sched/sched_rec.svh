// sched_rec: model of the recovery engine side. Takes the scheduler's events with random
// back-pressure, completes tags on OP_DONE, TIMEOUT and CUT, and runs read-retry sequences
// on a share of the reads: one or two attempts on a random subset of the sectors, then the
// done request, with restore when a retry level of the tag was set or the retry feature
// address is enabled (as the recovery engine does); the completion waits for the restore's
// OP_DONE exactly when restore is set, otherwise it is at once. The scheduler's port never
// holds a request (it queues them per die): a request that waits a cycle at the port fails.
// Reads marked in park get their retry state but no request: a directed test sends them.
// Copybacks (the recovery engine's copyback half): after the read's OP_DONE (or its end at
// a channel reset after its data output) a share of them is retried one to three times,
// each attempt a request with the whole sector mask; after the last attempt the done
// request (restore as for a read) and the outcome on cb_i after a decode latency (up to
// DEC_MAX): not ok for an aborted copyback, a read that timed out and a share drawn by
// +cb_fail, ok otherwise. The copyback completes when its program entry has ended (OP_DONE,
// TIMEOUT or CUT), the outcome was taken (or its read entry was cut while queued) and the
// restore owed has ended. cb_ready_o must be high whenever cb_valid_i is.
class sched_rec;
  typedef struct {
    int     tag;
    bit     ok;
    longint due;
  } cb_out_t;

  virtual idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) vif;
  sched_sb sb;
  sched_cfg cfg;
  sched_mem mem;
  idn_pkg::idn_retry_req_t rq[$];
  int rq_wait;
  int rq_wait_max;  // longest wait of a request at the port, in cycles
  int n_rq;  // requests taken by the port
  bit park[CFG.NUM_TAGS];  // directed: a failing read gets no request of its own
  int parked[$];  // ... such reads whose first read ended
  longint rq_acc_t[CFG.NUM_TAGS];  // time the port took the tag's last request
  cb_out_t cbq[$];  // copyback outcomes to send on cb_i
  longint now;
  bit cb_decided[CFG.NUM_TAGS];  // copyback outcome decided (queued or sent)
  bit cb_p_end[CFG.NUM_TAGS];  // copyback program entry ended
  bit cb_rs_owed[CFG.NUM_TAGS];  // copyback restore owed and not yet ended
  int n_cb_fail;  // outcomes drawn not ok (read failure)
  bit force_rt[CFG.NUM_TAGS];  // directed: the read is retried (three attempts)
  bit cb_hold[CFG.NUM_TAGS];  // directed: the copyback's outcome is held until cleared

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
    n_cb_fail = 0;
    reset();
  endfunction

  function void reset();
    rq.delete();
    rq_wait = 0;
    rq_wait_max = 0;
    n_rq = 0;
    foreach (park[t]) park[t] = 0;
    foreach (force_rt[t]) force_rt[t] = 0;
    foreach (cb_hold[t]) cb_hold[t] = 0;
    parked.delete();
    cbq.delete();
    now = 0;
    foreach (cb_decided[t]) begin
      cb_decided[t] = 0;
      cb_p_end[t]   = 0;
      cb_rs_owed[t] = 0;
    end
  endfunction

  function void send_retry(int tg, bit done);
    idn_pkg::idn_retry_req_t r = '0;
    r.tag  = idn_pkg::idn_tag_t'(tg);
    r.done = done;
    if (!done) begin
      idn_pkg::idn_smask_t m = sb.tags[tg].cmd.sect_mask & idn_pkg::idn_smask_t'($urandom());
      if (m == 0) m = sb.tags[tg].cmd.sect_mask;
      r.sect_mask           = m;
      r.retry_idx           = 4'($urandom_range(0, 15));
      sb.tags[tg].rt_mask   = m;
      sb.tags[tg].rt_idx    = r.retry_idx;
      sb.tags[tg].rt_landed = 0;
      sb.tags[tg].rt_rd_iss = 0;
    end else begin
      sb.tags[tg].rt_final = 1;
      r.restore = sb.tags[tg].lvl_set || sb.ctl.opt[idn_pkg::IDN_OPT_RETRY_FADDR].en;
    end
    rq.push_back(r);
    // Without restore the command completes at once; the scheduler issues nothing for it.
    if (done && !r.restore) sb.complete(tg);
  endfunction

  // The end of an operation of one or two tags (OP_DONE, or a read ended by a reset).
  function void op_done(idn_pkg::idn_nop_e kind, int t0, int t1);
    if (sb.tags[t0].busy && sb.tags[t0].in_retry) begin
      if (kind == idn_pkg::IDN_NOP_READ) begin
        if (sb.tags[t0].rt_left > 0) begin
          sb.tags[t0].rt_left--;
          send_retry(t0, 0);
        end else begin
          send_retry(t0, 1);
        end
      end else if (kind == idn_pkg::IDN_NOP_SET_FEAT && sb.tags[t0].rt_final) begin
        sb.complete(t0);
      end
      return;
    end
    for (int k = 0; k < ((t0 != t1) ? 2 : 1); k++) begin
      int tg = (k == 0) ? t0 : t1;
      if (kind == idn_pkg::IDN_NOP_READ && park[tg]) begin
        sb.tags[tg].in_retry = 1;
        sb.tags[tg].rt_left  = 0;
        park[tg]             = 0;
        parked.push_back(tg);
      end else if (kind == idn_pkg::IDN_NOP_READ && force_rt[tg]) begin
        // Directed: three attempts.
        force_rt[tg]         = 0;
        sb.tags[tg].in_retry = 1;
        sb.tags[tg].rt_left  = 2;
        send_retry(tg, 0);
      end else if (kind == idn_pkg::IDN_NOP_READ && ($urandom_range(0, 99) < cfg.retry_pct)) begin
        sb.tags[tg].in_retry = 1;
        sb.tags[tg].rt_left  = $urandom_range(0, 1);
        send_retry(tg, 0);
      end else begin
        sb.complete(tg);
      end
    end
  endfunction

  // A copyback attempt on every selected sector.
  function void cb_retry(int tg);
    idn_pkg::idn_retry_req_t r = '0;
    r.tag                 = idn_pkg::idn_tag_t'(tg);
    r.sect_mask           = sb.tags[tg].cmd.sect_mask;
    r.retry_idx           = 4'($urandom_range(0, 15));
    sb.tags[tg].rt_mask   = r.sect_mask;
    sb.tags[tg].rt_idx    = r.retry_idx;
    sb.tags[tg].rt_landed = 0;
    sb.tags[tg].rt_rd_iss = 0;
    rq.push_back(r);
  endfunction

  // The end of a copyback's retries: the done request, restore as for a read.
  function void cb_done_req(int tg);
    idn_pkg::idn_retry_req_t r = '0;
    r.tag                = idn_pkg::idn_tag_t'(tg);
    r.done               = 1;
    r.restore            = sb.tags[tg].lvl_set || sb.ctl.opt[idn_pkg::IDN_OPT_RETRY_FADDR].en;
    sb.tags[tg].rt_final = 1;
    cb_rs_owed[tg]       = r.restore;
    rq.push_back(r);
  endfunction

  function void cb_decide(int tg, bit ok);
    cb_out_t o;
    if (cb_decided[tg]) sb.fail($sformatf("copyback tag %0d: second outcome decided", tg));
    cb_decided[tg] = 1;
    o = '{tag: tg, ok: ok, due: now + $urandom_range(5, DEC_MAX)};
    cbq.push_back(o);
  endfunction

  // An attempt of a copyback's read ended with its data output.
  function void cb_read_end(int tg);
    bit ok;
    if (cb_decided[tg]) return;
    if (!sb.tags[tg].in_retry) begin
      if (!sb.tags[tg].aborted && $urandom_range(0, 99) < cfg.cb_rt_pct) begin
        sb.tags[tg].in_retry = 1;
        sb.tags[tg].rt_left  = $urandom_range(0, 2);
        cb_retry(tg);
        return;
      end
    end else begin
      if (sb.tags[tg].rt_final) return;
      if (sb.tags[tg].rt_left > 0 && !sb.tags[tg].aborted) begin
        sb.tags[tg].rt_left--;
        cb_retry(tg);
        return;
      end
      cb_done_req(tg);
    end
    ok = !sb.tags[tg].aborted;
    if (ok && $urandom_range(0, 99) < cfg.cb_fail) begin
      ok = 0;
      n_cb_fail++;
    end
    cb_decide(tg, ok);
  endfunction

  function void cb_try_complete(int tg);
    if (!sb.tags[tg].busy || !cb_p_end[tg] || cb_rs_owed[tg]) return;
    if (!sb.tags[tg].r_cut && !sb.tags[tg].cb_out) return;
    sb.complete(tg);
    cb_decided[tg] = 0;
    cb_p_end[tg]   = 0;
  endfunction

  function void cb_event(idn_pkg::idn_op_ev_t e);
    int tg = e.tag[0];
    case (e.ev)
      idn_pkg::IDN_EV_CUT: begin
        sb.cut(tg, e.kind);
        if (mem != null) mem.on_cut(tg, e.kind);
        if (e.kind == idn_pkg::IDN_NOP_PROGRAM) cb_p_end[tg] = 1;
      end
      idn_pkg::IDN_EV_TIMEOUT, idn_pkg::IDN_EV_OP_DONE: begin
        case (e.kind)
          idn_pkg::IDN_NOP_READ: begin
            if (e.ev == idn_pkg::IDN_EV_OP_DONE) begin
              cb_read_end(tg);
            end else if (!cb_decided[tg]) begin
              // The read (or a re-read) timed out: no retry, the outcome is not ok.
              if (sb.tags[tg].in_retry && !sb.tags[tg].rt_final) cb_done_req(tg);
              cb_decide(tg, 0);
            end
          end
          idn_pkg::IDN_NOP_PROGRAM: cb_p_end[tg] = 1;
          idn_pkg::IDN_NOP_SET_FEAT: if (sb.tags[tg].rt_final) cb_rs_owed[tg] = 0;
          default: ;
        endcase
      end
      default: ;
    endcase
    cb_try_complete(tg);
  endfunction

  // The copyback port: outcomes in order once due; the scheduler's ready is constant.
  function void cb_step();
    now++;
    if (vif.cb_valid && !vif.cb_ready) sb.fail("copyback outcome port not ready");
    if (vif.cb_valid && vif.cb_ready) begin
      cb_out_t o = cbq.pop_front();
      if (o.tag != vif.cb.tag) sb.fail("copyback outcome port: tag differs from the model's");
      sb.cb_outcome(o.tag, o.ok);
      cb_try_complete(o.tag);
    end
    vif.cb_valid <= (cbq.size() != 0) && (cbq[0].due <= now) && !cb_hold[cbq[0].tag];
    if (cbq.size() != 0) vif.cb <= '{tag: idn_pkg::idn_tag_t'(cbq[0].tag), ok: cbq[0].ok};
  endfunction

  function void on_event(idn_pkg::idn_op_ev_t e);
    sb.n_ev_out++;
    if (e.ev != idn_pkg::IDN_EV_RESET_DONE && sb.tags[e.tag[0]].busy && sb.tags[e.tag[0]].cb) begin
      cb_event(e);
      return;
    end
    case (e.ev)
      idn_pkg::IDN_EV_CUT: begin
        sb.cut(e.tag[0], e.kind);
        if (mem != null) mem.on_cut(e.tag[0], e.kind);
        sb.complete(e.tag[0]);
      end
      idn_pkg::IDN_EV_TIMEOUT: begin
        if (e.kind == idn_pkg::IDN_NOP_SUSPEND || e.kind == idn_pkg::IDN_NOP_RESUME) return;
        for (int k = 0; k < ((e.tag[0] != e.tag[1]) ? 2 : 1); k++) sb.complete(e.tag[k]);
      end
      idn_pkg::IDN_EV_OP_DONE: begin
        if (e.kind == idn_pkg::IDN_NOP_SUSPEND || e.kind == idn_pkg::IDN_NOP_RESUME) return;
        op_done(e.kind, e.tag[0], e.tag[1]);
      end
      // A read whose data output ran before a channel reset dropped its OP_DONE ends at the
      // reset (the recovery engine ends the attempt on DATA_DONE once its sectors resolve).
      idn_pkg::IDN_EV_RESET_DONE: begin
        foreach (sb.tags[t]) begin
          if (sb.tags[t].busy && sb.tags[t].rst_end) begin
            sb.tags[t].rst_end = 0;
            if (sb.tags[t].cb) begin
              cb_read_end(t);
              cb_try_complete(t);
            end else begin
              op_done(idn_pkg::IDN_NOP_READ, t, t);
            end
          end
        end
      end
      default: ;
    endcase
  endfunction

  function void step();
    if (vif.rec_ev_valid && vif.rec_ev_ready) on_event(vif.rec_ev);
    vif.rec_ev_ready <= ($urandom_range(0, 99) < 80);
    if (vif.retry_valid && vif.retry_ready) begin
      if (!(rq[0].done && !rq[0].restore)) sb.tags[rq[0].tag].rt_queued = 1;
      rq_acc_t[rq[0].tag] = $time;
      if (!rq[0].done) sb.tags[rq[0].tag].rt_acc_t = $time;
      void'(rq.pop_front());
      if (rq_wait > rq_wait_max) rq_wait_max = rq_wait;
      rq_wait = 0;
      n_rq++;
    end else if (vif.retry_valid) begin
      rq_wait++;
      sb.fail($sformatf("retry request of tag %0d held at the port", rq[0].tag));
    end
    vif.retry_valid <= (rq.size() != 0) && !(vif.retry_valid && vif.retry_ready && rq.size() == 0);
    if (rq.size() != 0) vif.retry <= rq[0];
  endfunction
endclass

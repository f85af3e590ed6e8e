// sched_rec: model of the recovery engine side. Takes the scheduler's events with random
// back-pressure, completes tags on OP_DONE, TIMEOUT and CUT, and runs read-retry sequences
// on a share of the reads: one or two attempts on a random subset of the sectors, then the
// done request, with restore when a retry level of the tag was set or the retry feature
// address is enabled (as the recovery engine does); the completion waits for the restore's
// OP_DONE exactly when restore is set, otherwise it is at once. The scheduler's port never
// holds a request (it queues them per die): a request that waits a cycle at the port fails.
// Reads marked in park get their retry state but no request: a directed test sends them.
class sched_rec;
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

  function new(
  virtual idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) v,
  sched_sb s,
  sched_cfg c);
    vif = v;
    sb  = s;
    cfg = c;
    reset();
  endfunction

  function void reset();
    rq.delete();
    rq_wait = 0;
    rq_wait_max = 0;
    n_rq = 0;
    foreach (park[t]) park[t] = 0;
    parked.delete();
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
      end else if (kind == idn_pkg::IDN_NOP_READ && ($urandom_range(0, 99) < cfg.retry_pct)) begin
        sb.tags[tg].in_retry = 1;
        sb.tags[tg].rt_left  = $urandom_range(0, 1);
        send_retry(tg, 0);
      end else begin
        sb.complete(tg);
      end
    end
  endfunction

  function void on_event(idn_pkg::idn_op_ev_t e);
    sb.n_ev_out++;
    case (e.ev)
      idn_pkg::IDN_EV_CUT: begin
        sb.cut(e.tag[0]);
        if (mem != null) mem.on_cut(e.tag[0]);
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
            op_done(idn_pkg::IDN_NOP_READ, t, t);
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

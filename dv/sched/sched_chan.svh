// sched_chan: model of one channel sequencer. Accepts operations with random back-pressure,
// runs them per die with random delays (a program or erase takes long enough to be
// suspended), returns their events one per cycle, suspends and resumes, and on an injected
// timeout resets the channel: everything accepted before the timeout event is dropped except
// the DATA_DONE of a read whose data output ran (its sectors landed: the sequencer reports it
// before RESET_DONE), and RESET_DONE follows; operations accepted from the timeout on run
// after the reset. The end of a read's data output is reported to the scoreboard and to the
// DMA model (which frees the chain as the DMA does once the sectors are delivered, whether or
// not the scheduler saw the DATA_DONE). With +land_tmo a read's data output ends, for that
// share of reads, just after another operation of the channel timed out. It checks that the
// scheduler never sends a second operation to a busy die except a cache follower or a read
// of a suspended die, and never a copyback's read to a die whose program or erase is
// suspended (a copyback read is no read for the suspend rules). The set features of a
// copyback's retry sequence is never made to time out (not modelled by the recovery model).
class sched_chan;
  typedef struct {
    idn_pkg::idn_op_t op;
    int               left;
    bit               tmo;
  } run_t;
  typedef struct {
    idn_pkg::idn_op_ev_t ev;
    idn_pkg::idn_op_t    op;
    int                  due;
  } evq_t;

  virtual idn_sched_if #(.NCH(CFG.NUM_CH), .ND(NUM_DIES)) vif;
  sched_sb                                                sb;
  sched_cfg                                               cfg;
  sched_mem                                               mem;
  int                                                     ch;
  run_t                                                   pend           [CFG.DIES_PER_CH] [$];
  run_t                                                   cur            [CFG.DIES_PER_CH];
  bit                                                     cur_v          [CFG.DIES_PER_CH];
  run_t                                                   susp           [CFG.DIES_PER_CH];
  bit                                                     susp_v         [CFG.DIES_PER_CH];
  bit                                                     last_cache     [CFG.DIES_PER_CH];
  int                                                     cache_at       [CFG.DIES_PER_CH];
  idn_pkg::idn_nop_e                                      last_kind      [CFG.DIES_PER_CH];
  evq_t                                                   evq            [              $];
  run_t                                                   held           [              $];
  bit                                                     in_reset;
  int                                                     rst_left;
  int                                                     now;
  int                                                     n_dropped;
  int                                                     n_susp_dropped;
  int                                                     n_land_tmo;

  function new(
  virtual idn_sched_if #(
      .NCH(CFG.NUM_CH),
      .ND (NUM_DIES)
  ) v,
  sched_sb s,
  sched_cfg c,
               int chan);
    vif = v;
    sb = s;
    cfg = c;
    ch = chan;
    // A SUSPEND that reaches the die after its program ended is dropped, as the sequencer
    // does; counted from the start of the test.
    n_susp_dropped = 0;
    reset();
  endfunction

  function void reset();
    foreach (pend[d]) pend[d].delete();
    foreach (cur_v[d]) begin
      cur_v[d] = 0;
      susp_v[d] = 0;
      last_cache[d] = 0;
    end
    evq.delete();
    held.delete();
    in_reset = 0;
    rst_left = 0;
    now = 0;
    n_dropped = 0;
  endfunction

  // A read's data output ended: its sectors are in their slots.
  function void land(idn_pkg::idn_op_t op);
    sb.landed(op);
    if (mem != null) mem.land(op);
  endfunction

  // Another die of the channel with an operation running (not a suspend or resume, nor a
  // copyback's set features), or -1.
  function int other_busy(int d);
    for (int o = 0; o < CFG.DIES_PER_CH; o++) begin
      // A copyback's set features timing out is not modelled (see the header): the recovery
      // model would decide no outcome for the copyback.
      if (o != d && cur_v[o] && cur[o].left > 0 && cur[o].op.kind != idn_pkg::IDN_NOP_SUSPEND &&
          cur[o].op.kind != idn_pkg::IDN_NOP_RESUME &&
          !(cur[o].op.kind == idn_pkg::IDN_NOP_SET_FEAT && sb.tags[cur[o].op.tag[0]].cb))
        return o;
    end
    return -1;
  endfunction

  function int op_time(idn_pkg::idn_op_t op);
    // Fixed die times (+t_rd, +t_pg) draw nothing.
    if (op.kind == idn_pkg::IDN_NOP_READ && cfg.t_rd != 0) return cfg.t_rd;
    if (op.kind == idn_pkg::IDN_NOP_PROGRAM && cfg.t_pg != 0) return cfg.t_pg;
    case (op.kind)
      idn_pkg::IDN_NOP_READ:    return 40 + $urandom_range(0, 200);
      idn_pkg::IDN_NOP_PROGRAM: return PROG_MAX - 1500 + $urandom_range(0, 1500);
      idn_pkg::IDN_NOP_ERASE:   return ERASE_MAX - 2000 + $urandom_range(0, 2000);
      default:                  return 20 + $urandom_range(0, 30);
    endcase
  endfunction

  function void push_ev(idn_pkg::idn_op_t op, idn_pkg::idn_ev_e e, int delay);
    evq_t q;
    q.ev            = '0;
    q.ev.ev         = e;
    q.ev.kind       = op.kind;
    q.ev.ldie       = op.ldie;
    q.ev.plane_mask = op.plane_mask;
    q.ev.tag        = op.tag;
    q.ev.nstat      = 8'hE0;
    q.op            = op;
    q.due           = now + delay;
    evq.push_back(q);
  endfunction

  function bool_busy(int d);
    return cur_v[d] || (pend[d].size() != 0);
  endfunction

  function void accept(idn_pkg::idn_op_t op);
    run_t r;
    int   d = op.ldie;
    r.op   = op;
    r.left = op_time(op);
    r.tmo  = ($urandom_range(0, 999) < cfg.tmo_pct);
    if (op.kind == idn_pkg::IDN_NOP_SUSPEND || op.kind == idn_pkg::IDN_NOP_RESUME) r.tmo = 0;
    if (op.kind == idn_pkg::IDN_NOP_SET_FEAT && sb.tags[op.tag[0]].cb) r.tmo = 0;
    sb.chan_rst[ch] = in_reset;
    sb.issue(ch, op);
    if (in_reset) begin
      held.push_back(r);
      return;
    end
    place(r);
  endfunction

  function void place(run_t r);
    int d = r.op.ldie;
    if (r.op.kind == idn_pkg::IDN_NOP_SUSPEND) begin
      if (cur_v[d] && idn_sched_pkg::sch_is_destructive(
              cur[d].op.kind
          ) && cur[d].op.tag == r.op.tag && pend[d].size() == 0) begin
        susp[d]   = cur[d];
        susp_v[d] = 1;
        cur_v[d]  = 0;
        push_ev(susp[d].op, idn_pkg::IDN_EV_SUSPENDED, 5);
      end else begin
        n_dropped++;
        // Only a program that already ended excuses the SUSPEND: one behind a queued cache
        // follower is a scheduler error (no suspend inside a cache chain).
        if (pend[d].size() != 0) sb.fail($sformatf("SUSPEND of die %0d inside a cache chain", d));
        n_susp_dropped++;
      end
      return;
    end
    if (r.op.kind == idn_pkg::IDN_NOP_RESUME) begin
      if (susp_v[d] && !cur_v[d] && susp[d].op.tag == r.op.tag) begin
        cur[d] = susp[d];
        cur_v[d] = 1;
        susp_v[d] = 0;
        push_ev(cur[d].op, idn_pkg::IDN_EV_RESUMED, 1);
      end else n_dropped++;
      return;
    end
    if (bool_busy(d) && !(last_cache[d] && last_kind[d] == r.op.kind))
      sb.fail($sformatf(
              "operation of tag %0d sent to busy die %0d of channel %0d", r.op.tag[0], d, ch));
    if (susp_v[d] && r.op.kind != idn_pkg::IDN_NOP_READ)
      sb.fail("non-read operation sent to a die with a suspended operation");
    if (susp_v[d] && r.op.kind == idn_pkg::IDN_NOP_READ && sb.tags[r.op.tag[0]].cb)
      sb.fail($sformatf(
              "copyback read of tag %0d sent to die %0d of channel %0d while suspended",
              r.op.tag[0],
              d,
              ch
              ));
    last_cache[d] = r.op.cache;
    last_kind[d]  = r.op.kind;
    cache_at[d]   = now;
    pend[d].push_back(r);
  endfunction

  // One cycle: sample the handshake, run the dies, emit at most one event, drive ready.
  // A cache operation's follower already holds its slots (read) or its data (program): it
  // reaches the channel within a bound: up to four operations of the die in flight that run
  // one after the other in this model (4,500 cycles at most each), then the scheduler's
  // bounded wait for a further follower, the builder and the channel back-pressure.
  localparam int FOLLOW_BOUND = 20000;

  function void step();
    now++;
    for (int d = 0; d < CFG.DIES_PER_CH; d++)
    if (last_cache[d] && !in_reset && now - cache_at[d] > FOLLOW_BOUND)
      sb.fail($sformatf(
              "cache follower of die %0d of channel %0d not sent (kind %0d, %0d cycles)",
              d,
              ch,
              last_kind[d],
              now - cache_at[d]
              ));
    if (vif.op_valid[ch] && vif.op_ready[ch]) accept(vif.op[ch]);
    for (int d = 0; d < CFG.DIES_PER_CH; d++) begin
      if (!cur_v[d] && pend[d].size() != 0) begin
        cur[d]   = pend[d].pop_front();
        cur_v[d] = 1;
      end
      if (cur_v[d]) begin
        if (cur[d].left > 0) cur[d].left--;
        else begin
          if (cur[d].tmo) push_ev(cur[d].op, idn_pkg::IDN_EV_TIMEOUT, 0);
          else begin
            if (cur[d].op.kind == idn_pkg::IDN_NOP_READ) begin
              // Directed: another operation of the channel times out just before this data
              // output ends, so the DATA_DONE follows the TIMEOUT.
              int o = other_busy(d);
              if (!in_reset && cfg.land_tmo != 0 && o >= 0 && $urandom_range(
                      0, 999
                  ) < cfg.land_tmo) begin
                push_ev(cur[o].op, idn_pkg::IDN_EV_TIMEOUT, 0);
                cur_v[o] = 0;
                n_land_tmo++;
              end
              land(cur[d].op);
              push_ev(cur[d].op, idn_pkg::IDN_EV_DATA_DONE, 0);
            end
            push_ev(cur[d].op, idn_pkg::IDN_EV_OP_DONE, 0);
          end
          cur_v[d] = 0;
        end
      end
    end
    vif.op_ev_valid[ch] <= 1'b0;
    if (in_reset && rst_left > 0) rst_left--;
    // RESET_DONE once the reset time has passed and the kept DATA_DONE events are out.
    if (in_reset && rst_left == 0 && evq.size() == 0) begin
      idn_pkg::idn_op_ev_t e = '0;
      e.ev = idn_pkg::IDN_EV_RESET_DONE;
      vif.op_ev[ch]       <= e;
      vif.op_ev_valid[ch] <= 1'b1;
      sb.n_ev_in++;
      sb.n_rst_done++;
      sb.chan_reset_done(ch);
      in_reset = 0;
      while (held.size() != 0) place(held.pop_front());
    end else if (evq.size() != 0 && evq[0].due <= now) begin
      evq_t q = evq.pop_front();
      vif.op_ev[ch]       <= q.ev;
      vif.op_ev_valid[ch] <= 1'b1;
      sb.chan_event(ch, q.ev, q.op);
      if (q.ev.ev == idn_pkg::IDN_EV_TIMEOUT) begin
        evq_t keep[$];
        // Channel reset: drop everything accepted so far on this channel; the DATA_DONE of a
        // read whose data output ran is still reported, before RESET_DONE.
        sb.chan_interrupt(ch);
        foreach (pend[d]) pend[d].delete();
        foreach (cur_v[d]) begin
          cur_v[d] = 0;
          susp_v[d] = 0;
          last_cache[d] = 0;
        end
        foreach (evq[i])
        if (evq[i].ev.ev == idn_pkg::IDN_EV_DATA_DONE && evq[i].ev.kind == idn_pkg::IDN_NOP_READ)
          keep.push_back(evq[i]);
        evq = keep;
        in_reset = 1;
        rst_left = 100 + $urandom_range(0, 100);
      end
    end
    vif.op_ready[ch] <= ($urandom_range(0, 99) < 70);
    for (int d = 0; d < CFG.DIES_PER_CH; d++)
    vif.seq_pend[ch*CFG.DIES_PER_CH+d] <= (cfg.seq_room != 0) && (pend[d].size() != 0);
  endfunction
endclass

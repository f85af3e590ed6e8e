// tb_fe_sched: die scheduler, DMA and recovery engine stub of the front-end testbench.
// Function: takes every command, checks it against the reference decode of its
//   descriptor (only valid descriptors, each once) and that no die holds more than
//   DIE_Q_DEPTH commands (the credit rule); serves each die's queue in order after a
//   random delay (a held die is not served) and returns one credit per served command.
//   For each served command it looks up the scatter list (checked against the
//   descriptor, fixed latency, in order) and then sends a completion request with random
//   status and result fields, which the firmware model later compares with the entry.
//   XOR engine and read-out model (the XOR engine chapter's integration section): counts
//   per context the accumulates registered on the command port (a clear or read-out taken
//   only at count zero), each finishing a random time after its command is served; checks
//   that every accumulate registers in the cycle before its command is issued, that a
//   parity program or read-out leaves the front end only at count zero with every earlier
//   accumulate of its ring and context finished, and that no accumulate of a context
//   registers while one of its waiters, or a waiter posted before it on its ring, has not
//   read the context. Served parity programs and read-outs (xro) read their context on the
//   read request port (xrd) before they complete; x_cut_pct of the served parity programs
//   complete without reading (cut while queued by an abort), and then the context must unlock
//   at their completion request. An XOR request marked aborted may only come for a waiter
//   whose tag was aborted since it was posted; it leaves at any count and locks its context
//   until its completion request. Every accumulate is registered with outc. A copyback
//   (copyback chapter, Front end) enters two entries, one on its source die and one on its
//   destination die (two on one die), each served and credited on its own; the command must
//   find both credits in the cycle it is sent, no command may follow it in the next cycle, and
//   its completion is requested once both entries are served. Dies can be held (not served)
//   and served at most once every die_gap cycles; the cycle of each credit return is logged
//   per die.
// Latency, handshakes: drives after each rising edge, samples at the edge.
class tb_fe_sched;
  typedef struct {
    int unsigned     tag;
    longint unsigned t;
  } q_t;

  virtual tb_fe_if vif;
  tb_fe_fw fw;
  int unsigned dly_min = 1;
  int unsigned dly_max = 60;
  int unsigned req_pct = 60;
  int hold_die = -1;
  bit held[NDIES];  // dies not served (besides hold_die)
  int unsigned die_gap[NDIES];  // at least this many cycles between two services of a die
  longint unsigned last_srv[NDIES];
  longint unsigned cred_cyc[NDIES][$];  // cycles of the credit returns, per die
  int unsigned cb_left[int unsigned];  // copyback tag -> entries not yet served
  longint unsigned cb_cyc[int unsigned];  // copyback tag -> cycle its command was taken
  longint unsigned disp_cyc[int unsigned];  // tag -> cycle its command was taken (any kind)
  bit cb_prev;  // a copyback command was taken in the previous cycle
  int unsigned n_cb;
  q_t dq[NDIES][$];
  int unsigned done_q[$];
  int unsigned cpl_q[$];
  int unsigned sgl_pend[$];
  longint unsigned sgl_time[$];
  int sgl_lat = -1;
  bit sgl_act;
  int unsigned sgl_cur;
  bit cpl_act;
  idn_cpl_req_t cpl_cur;
  longint unsigned now;
  int unsigned n_cmd;
  int unsigned n_cmd_ring[NSQ];
  int unsigned disp_log[$];  // ring of each command in dispatch order
  // XOR engine and read-out model
  int xcnt[XN];  // outstanding accumulates per context
  int xpend[XN];  // waiter released, not yet read (tag), -1 none
  bit xacc_v;  // an accumulate registered in the previous cycle
  idn_xor_cmd_t xacc_c;
  q_t xdec_q[$];  // accumulates to finish (tag, time)
  int unsigned xrd_q[$];  // waiters to read their context (tag)
  bit xrd_act;
  int unsigned xrd_cur;
  int unsigned n_xacc;
  int unsigned n_xpar;
  int unsigned n_xro;
  int unsigned n_xrd;
  int unsigned x_cut_pct = 0;  // served parity programs that complete without a read
  bit xab_seen[int unsigned];  // tag -> aborted since it was posted
  int unsigned n_xab;  // waiters sent out aborted by the front end
  int unsigned n_xcut;  // parity programs completed without a read
  int unsigned n_xunlock;  // contexts unlocked by a completion request

  function new(virtual tb_fe_if vif, tb_fe_fw fw);
    this.vif = vif;
    this.fw  = fw;
    foreach (xpend[c]) xpend[c] = -1;
  endfunction

  function bit idle();
    for (int d = 0; d < NDIES; d++) if (dq[d].size() > 0) return 0;
    for (int c = 0; c < XN; c++) if (xcnt[c] != 0 || xpend[c] >= 0) return 0;
    return (done_q.size() == 0) && (cpl_q.size() == 0) && (sgl_pend.size() == 0) &&
        (cb_left.size() == 0) &&
        !sgl_act && !cpl_act && (xdec_q.size() == 0) && (xrd_q.size() == 0) && !xrd_act;
  endfunction

  // A parity program or read-out leaves the front end: its context's count is zero and
  // every accumulate of its context posted before it on its ring has finished.
  function void x_release(int unsigned tag);
    int unsigned c;
    c = x_ctx(fw.rec[tag].d);
    if (xcnt[c] != 0) tb_fail($sformatf("tag %0d left the front end at count %0d", tag, xcnt[c]));
    if (xpend[c] >= 0) tb_fail($sformatf("tag %0d released before tag %0d read", tag, xpend[c]));
    foreach (fw.rec[t]) begin
      if (!fw.rec[t].invalid && fw.rec[t].ring == fw.rec[tag].ring && is_xacc(
              fw.rec[t].d
          ) && x_ctx(
              fw.rec[t].d
          ) == c && fw.rec[t].seq < fw.rec[tag].seq && !fw.rec[t].xdone) begin
        tb_fail($sformatf("tag %0d released before the earlier accumulate %0d finished", tag, t));
      end
    end
    xpend[c] = tag;
  endfunction

  // An accumulate registers: no waiter of its context released and unread, none posted
  // before it on its ring and unread.
  function void x_register(int unsigned tag);
    int unsigned c;
    c = x_ctx(fw.rec[tag].d);
    if (xpend[c] >= 0)
      tb_fail($sformatf("accumulate %0d registered before tag %0d read", tag, xpend[c]));
    foreach (fw.rec[t]) begin
      if (!fw.rec[t].invalid && fw.rec[t].ring == fw.rec[tag].ring && is_xwait(
              fw.rec[t].d
          ) && x_ctx(
              fw.rec[t].d
          ) == c && fw.rec[t].seq < fw.rec[tag].seq && !fw.rec[t].xread) begin
        tb_fail($sformatf("accumulate %0d registered before the earlier waiter %0d read", tag, t));
      end
    end
  endfunction

  function void take_cmd(idn_cmd_t c);
    int unsigned tag;
    idn_cmd_t    r;
    q_t          e;
    tag = c.tag;
    if (!fw.rec.exists(tag)) tb_fail($sformatf("command for unknown tag %0d", tag));
    if (fw.rec[tag].invalid) tb_fail($sformatf("invalid descriptor tag %0d dispatched", tag));
    if (fw.rec[tag].dispatched) tb_fail($sformatf("tag %0d dispatched twice", tag));
    r = ref_cmd(fw.rec[tag].d);
    if (c != r) tb_fail($sformatf("tag %0d: command %h, reference %h", tag, c, r));
    if (fw.rec[tag].d.hdr.opcode == 11) tb_fail($sformatf("read-out %0d sent to a die", tag));
    if (is_xacc(fw.rec[tag].d)) begin
      if (!xacc_v || 32'(xacc_c.ctx) != x_ctx(
              fw.rec[tag].d
          ) || xacc_c.clear != x_clear(
              fw.rec[tag].d
          )) begin
        tb_fail($sformatf("accumulate %0d issued without its registration", tag));
      end
      x_register(tag);
      xacc_v = 0;
    end else if (xacc_v) begin
      tb_fail($sformatf("registration for tag %0d, not an accumulate", tag));
    end
    if (is_xwait(fw.rec[tag].d)) begin
      x_release(tag);
      n_xpar++;
    end
    fw.rec[tag].dispatched = 1;
    disp_cyc[tag] = now;
    if (c.kind == IDN_NOP_COPYBACK) begin
      // Both credits in the cycle of the command: one of each die, or two of one die.
      if (c.die == c.dst_die) begin
        if (dq[c.die].size() + 2 > CFG.DIE_Q_DEPTH) begin
          tb_fail($sformatf(
                  "copyback %0d on die %0d with %0d of %0d entries taken: two credits needed",
                  tag,
                  c.die,
                  dq[c.die].size(),
                  CFG.DIE_Q_DEPTH
                  ));
        end
      end else if (dq[c.die].size() >= CFG.DIE_Q_DEPTH ||
                   dq[c.dst_die].size() >= CFG.DIE_Q_DEPTH) begin
        tb_fail($sformatf(
                "copyback %0d sent without a credit of die %0d (%0d taken) and of die %0d (%0d)",
                tag,
                c.die,
                dq[c.die].size(),
                c.dst_die,
                dq[c.dst_die].size()
                ));
      end
      e.tag = tag;
      e.t   = now + dly_min + $urandom_range(dly_max - dly_min);
      dq[c.die].push_back(e);
      e.t = now + dly_min + $urandom_range(dly_max - dly_min);
      dq[c.dst_die].push_back(e);
      cb_left[tag] = 2;
      cb_cyc[tag]  = now;
      n_cb++;
    end else begin
      if (dq[c.die].size() >= CFG.DIE_Q_DEPTH) begin
        tb_fail($sformatf("die %0d: command beyond its %0d credits", c.die, CFG.DIE_Q_DEPTH));
      end
      e.tag = tag;
      e.t   = now + dly_min + $urandom_range(dly_max - dly_min);
      dq[c.die].push_back(e);
    end
    n_cmd++;
    n_cmd_ring[fw.rec[tag].ring]++;
    disp_log.push_back(fw.rec[tag].ring);
  endfunction

  function void check_sgl(idn_sgl_t s);
    int unsigned tag;
    int          lat;
    idn_desc_t   d;
    if (sgl_pend.size() == 0) tb_fail("scatter list response without a request");
    tag = sgl_pend.pop_front();
    lat = int'(now - sgl_time.pop_front());
    if (sgl_lat < 0) sgl_lat = lat;
    if (lat != sgl_lat) tb_fail($sformatf("scatter list latency %0d, was %0d", lat, sgl_lat));
    d = fw.rec[tag].d;
    if (s.sect_mask != d.hdr.sect_mask || s.seg != d.seg ||
        s.xctl != ((d.hdr.opcode inside {1, 2, 11}) ? d.hdr.feat_addr : 8'h00)) begin
      tb_fail($sformatf("tag %0d: scatter list differs from the descriptor", tag));
    end
    cpl_q.push_back(tag);
  endfunction

  function idn_cpl_req_t random_cpl(int unsigned tag);
    idn_cpl_req_t c;
    int unsigned  p;
    c             = '0;
    p             = $urandom_range(99);
    c.tag         = 8'(tag);
    c.status      = (p < 60) ? IDN_ST_OK : idn_status_e'(2 + $urandom_range(6));
    c.result      = $urandom();
    c.erased_mask = $urandom();
    c.tot_cbits   = 16'($urandom());
    c.max_cbits   = 8'($urandom());
    c.retries     = 8'($urandom_range(15));
    return c;
  endfunction

  task run();
    logic [NDIES-1:0] credit;
    forever begin
      @(posedge vif.clk);
      now++;
      if (!vif.rst_n) begin
        foreach (dq[d]) dq[d].delete();
        cb_left.delete();
        cb_prev = 0;
        done_q.delete();
        cpl_q.delete();
        sgl_pend.delete();
        sgl_time.delete();
        sgl_act = 0;
        cpl_act = 0;
        foreach (xcnt[k]) begin
          xcnt[k]  = 0;
          xpend[k] = -1;
        end
        xab_seen.delete();
        xacc_v = 0;
        xdec_q.delete();
        xrd_q.delete();
        xrd_act = 0;
        vif.xrdy_rand     <= 1'b0;
        vif.xrd_valid     <= 1'b0;
        vif.xro_ready     <= 1'b0;
        vif.xst           <= '0;
        vif.cmd_credit    <= '0;
        vif.sgl_valid     <= 1'b0;
        vif.cpl_req_valid <= 1'b0;
        continue;
      end
      // The command issued in the previous cycle (an accumulate registered in that cycle).
      // None in the cycle after a copyback (the scheduler enters its program entry then).
      if (vif.cmd_valid && cb_prev) tb_fail("a command in the cycle after a copyback");
      cb_prev = vif.cmd_valid && (vif.cmd.kind == IDN_NOP_COPYBACK);
      if (vif.cmd_valid) take_cmd(vif.cmd);
      if (xacc_v) tb_fail("XOR registration without its command");
      // XOR engine command port
      if (vif.xcmd_valid) begin
        if (vif.xcmd.op != IDN_XOR_ACC && vif.xcmd.op != IDN_XOR_READOUT) tb_fail("XOR clear sent");
        if (vif.xcmd.op == IDN_XOR_ACC && vif.xcmd.clear && !vif.xst[vif.xcmd.ctx].cnt_zero) begin
          tb_fail($sformatf("accumulate with clear presented at count %0d", xcnt[vif.xcmd.ctx]));
        end
      end
      // Aborts of tags posted and not yet sent out (the front end applies one to a waiter
      // in its aside slot only).
      if (vif.abort_valid && fw.rec.exists(vif.abort_tag) && !fw.rec[vif.abort_tag].dispatched)
        xab_seen[vif.abort_tag] = 1;
      if (vif.xcmd_valid && vif.xcmd.op == IDN_XOR_ACC && !vif.xcmd.outc)
        tb_fail("accumulate registered without its outcome");
      if (vif.xcmd_valid && vif.xcmd_ready) begin
        if (vif.xcmd.op == IDN_XOR_ACC) begin
          if (vif.xcmd.clear && xcnt[vif.xcmd.ctx] != 0) tb_fail("clear taken at a non-zero count");
          xcnt[vif.xcmd.ctx]++;
          xacc_v = 1;
          xacc_c = vif.xcmd;
          n_xacc++;
        end else begin
          if (!xrd_act || vif.xcmd.ctx != 2'(x_ctx(fw.rec[xrd_cur].d)))
            tb_fail("read-out not requested");
        end
      end
      if (vif.xro_valid && vif.xro_ready && vif.xro.aborted) begin
        int unsigned t;
        int unsigned c;
        t = vif.xro.tag;
        if (!fw.rec.exists(
                t
            ) || !is_xwait(
                fw.rec[t].d
            ) || fw.rec[t].invalid || fw.rec[t].dispatched || !xab_seen.exists(
                t
            )) begin
          tb_fail($sformatf("aborted XOR request for tag %0d, not an aborted waiter", t));
        end
        c = x_ctx(fw.rec[t].d);
        if (32'(vif.xro.ctx) != c) tb_fail($sformatf("aborted XOR request %0d: context", t));
        if (xpend[c] >= 0) tb_fail($sformatf("tag %0d released before tag %0d read", t, xpend[c]));
        fw.rec[t].dispatched = 1;
        xpend[c] = t;  // locked until its completion request
        done_q.push_back(t);
        n_xab++;
      end else if (vif.xro_valid && vif.xro_ready) begin
        int unsigned t;
        t = vif.xro.tag;
        if (!fw.rec.exists(t) || fw.rec[t].d.hdr.opcode != 11 || fw.rec[t].invalid) begin
          tb_fail($sformatf("XOR read-out request for tag %0d", t));
        end
        if (32'(vif.xro.ctx) != x_ctx(
                fw.rec[t].d
            ) || vif.xro.sect_mask != fw.rec[t].d.hdr.sect_mask) begin
          tb_fail($sformatf("XOR read-out %0d: context or sectors differ", t));
        end
        if (fw.rec[t].dispatched) tb_fail($sformatf("read-out %0d released twice", t));
        fw.rec[t].dispatched = 1;
        x_release(t);
        xrd_q.push_back(t);
        n_xro++;
      end
      // Context reads: the request is held until the engine takes it.
      if (xrd_act && vif.xrd_ready) begin
        int unsigned c;
        c = x_ctx(fw.rec[xrd_cur].d);
        if (xpend[c] != int'(xrd_cur)) tb_fail($sformatf("context read of tag %0d", xrd_cur));
        xpend[c] = -1;
        fw.rec[xrd_cur].xread = 1;
        done_q.push_back(xrd_cur);
        xrd_act = 0;
        n_xrd++;
      end
      if (!xrd_act && xrd_q.size() > 0 && $urandom_range(99) < req_pct) begin
        xrd_cur = xrd_q.pop_front();
        xrd_act = 1;
      end
      // Accumulates finish (last word or cancel) in any order; their completion follows.
      for (int i = xdec_q.size() - 1; i >= 0; i--) begin
        if (xdec_q[i].t <= now) begin
          int unsigned t;
          t = xdec_q[i].tag;
          xcnt[x_ctx(fw.rec[t].d)]--;
          fw.rec[t].xdone = 1;
          done_q.push_back(t);
          xdec_q.delete(i);
        end
      end
      credit = '0;
      for (int d = 0; d < NDIES; d++) begin
        if (dq[d].size() > 0 && dq[d][0].t <= now && d != hold_die && !held[d] &&
            now >= last_srv[d] + die_gap[d]) begin
          automatic int unsigned t = dq[d].pop_front().tag;
          automatic q_t e;
          last_srv[d] = now;
          cred_cyc[d].push_back(now);
          if (cb_left.exists(t)) begin
            // One entry of a copyback: the completion follows its last entry.
            cb_left[t]--;
            if (cb_left[t] == 0) begin
              cb_left.delete(t);
              done_q.push_back(t);
            end
          end else if (is_xacc(fw.rec[t].d)) begin
            e.tag = t;
            e.t   = now + $urandom_range(dly_max);
            xdec_q.push_back(e);
          end else if (is_xwait(fw.rec[t].d) && ($urandom_range(99) < x_cut_pct)) begin
            done_q.push_back(t);  // cut while queued: completes without reading
            n_xcut++;
          end else if (is_xwait(fw.rec[t].d)) begin
            xrd_q.push_back(t);  // a parity program reads its context once its slots are reserved
          end else begin
            done_q.push_back(t);
          end
          credit[d] = 1'b1;
        end
      end
      if (vif.sgl_rvalid) check_sgl(vif.sgl);
      if (sgl_act && vif.sgl_ready) begin
        sgl_pend.push_back(sgl_cur);
        sgl_time.push_back(now);
        sgl_act = 0;
      end
      if (!sgl_act && done_q.size() > 0 && $urandom_range(99) < req_pct) begin
        sgl_cur = done_q.pop_front();
        sgl_act = 1;
      end
      if (cpl_act && vif.cpl_req_ready) begin
        fw.sent[cpl_cur.tag] = cpl_cur;
        cpl_act = 0;
        // A waiter that completes without having read unlocks its context.
        if (fw.rec.exists(
                cpl_cur.tag
            ) && is_xwait(
                fw.rec[cpl_cur.tag].d
            ) && !fw.rec[cpl_cur.tag].xread) begin
          int unsigned c;
          c = x_ctx(fw.rec[cpl_cur.tag].d);
          if (xpend[c] != int'(cpl_cur.tag)) begin
            tb_fail($sformatf("tag %0d completes unread, not holding its context", cpl_cur.tag));
          end
          xpend[c] = -1;
          fw.rec[cpl_cur.tag].xread = 1;
          n_xunlock++;
        end
        if (xab_seen.exists(cpl_cur.tag)) xab_seen.delete(cpl_cur.tag);
      end
      if (!cpl_act && cpl_q.size() > 0 && $urandom_range(99) < req_pct) begin
        cpl_cur = random_cpl(cpl_q.pop_front());
        cpl_act = 1;
      end
      vif.cmd_credit    <= credit;
      vif.sgl_valid     <= sgl_act;
      vif.sgl_tag       <= 8'(sgl_cur);
      vif.cpl_req_valid <= cpl_act;
      vif.cpl_req       <= cpl_cur;
      vif.xrdy_rand     <= ($urandom_range(99) < 70);
      vif.xro_ready     <= ($urandom_range(99) < 60);
      vif.xrd_valid     <= xrd_act;
      vif.xrd_ctx       <= xrd_act ? 2'(x_ctx(fw.rec[xrd_cur].d)) : 2'd0;
      for (int c = 0; c < XN; c++) begin
        vif.xst[c].cnt      <= 9'(xcnt[c]);
        vif.xst[c].cnt_zero <= (xcnt[c] == 0);
        vif.xst[c].state    <= (xcnt[c] != 0) ? IDN_XST_ACC : IDN_XST_IDLE;
        vif.xst[c].busy     <= 1'b0;
      end
    end
  endtask
endclass

// idn_chan_env: environment of one channel: the PHY and die models, the buffer, next-slot,
// free and decode-job models, an operation driver playing the die scheduler, an event
// monitor and the scoreboard. Every expected value is computed from the specification and
// the die model's array: slot contents after a read are the die's bytes of each selected
// sector descrambled with the reference scrambler, decode jobs carry slot, tag, sector
// index, t, the zero-bit count of the raw area and the expected address tag; after a
// program the die's page holds the scrambled slot bytes of each sector at column i * A(t).
// Each cycle: drive inputs at the falling edge, sample one time unit later.
class idn_chan_env;
  virtual idn_chan_if vif;
  idn_nand_phy phy;
  idn_chan_buf_model bufm;
  idn_chan_nxt_model nxt;
  idn_chan_free_sink fsink;
  idn_chan_dec_sink dsink;
  idn_pkg::idn_ctl_t ctl;
  longint cyc;

  // Operation driver
  int unsigned max_out = 1;  // operations outstanding per die
  idn_chan_op_rec pend[$];
  idn_chan_op_rec outq[ND][$];
  idn_chan_op_rec late_ok[ND][$];  // retired reads that may still report OP_DONE
  idn_chan_op_rec cur;
  bit cur_v;
  int unsigned n_ops, n_retired;

  // Slots
  int unsigned pool[$];
  idn_chan_op_rec prog_owner[int];
  idn_chan_op_rec read_owner[int];

  // Channel-wide events and measurements
  int unsigned n_rst_done;
  longint t_rst_done;
  bit meas;
  longint n_dqb, n_meas;
  bit in_reset;
  bit trace;  // +chan_trace: print every operation presented to the channel
  int unsigned raw_wait = 400;
  idn_chan_op_rec aborted[$];  // reads given up after an abort
  bit abort_req;
  idn_pkg::idn_tag_t abort_req_tag;

  function new(virtual idn_chan_if vif, idn_nand_phy phy);
    this.vif = vif;
    this.phy = phy;
    trace = $test$plusargs("chan_trace");
    bufm = new(vif);
    nxt = new(vif);
    fsink = new(vif);
    dsink = new(vif);
    for (int unsigned s = 0; s < CFG.BUF_SECTORS; s++) pool.push_back(s);
  endfunction

  function void err(string msg);
    idn_nand_log::err("chan", msg);
  endfunction

  function void set_ctl(idn_pkg::idn_ctl_t c);
    ctl = c;
    vif.ctl = c;
    phy.set_ctl(c);
  endfunction

  static function int unsigned area_bytes(int unsigned t);
    return idn_area_bytes(CFG, t);
  endfunction

  function int unsigned row(int unsigned blk, int unsigned pl, int unsigned pg);
    return (blk << (ctl.page_bits + 1)) | (pl << ctl.page_bits) | pg;
  endfunction

  // Global die index of a die of channel 0.
  static function int unsigned gdie(int unsigned d);
    return d;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per-cycle loop
  // ---------------------------------------------------------------------------------------
  task run();
    vif.op_valid = 0;
    vif.op = '0;
    vif.abort_valid = 0;
    vif.abort_tag = '0;
    fork
      forever begin
        @(negedge vif.clk);
        cyc++;
        bufm.drive();
        nxt.drive();
        fsink.drive();
        dsink.drive();
        drive_op();
        #1;
        bufm.sample();
        nxt.sample();
        fsink.sample();
        dsink.sample();
        sample_op();
        while (dsink.got.size() != 0) on_job(dsink.got.pop_front());
        while (fsink.got.size() != 0) on_free(fsink.got.pop_front());
        raw_reads();
        if (meas) begin
          n_meas++;
          if (vif.dq_busy) n_dqb++;
        end
      end
    join_none
  endtask

  function bit eligible(idn_chan_op_rec r);
    if (outq[r.op.ldie].size() >= max_out) return 0;
    if (r.op.kind == IDN_NOP_READ || r.op.kind == IDN_NOP_PROGRAM)
      if (pool.size() < r.nsect) return 0;
    return 1;
  endfunction

  function void drive_op();
    vif.abort_valid = abort_req;
    vif.abort_tag = abort_req_tag;
    abort_req = 0;
    if (!vif.rst_n) begin
      vif.op_valid = 0;
      return;
    end
    if (!cur_v) begin
      foreach (pend[i]) begin
        // Operations of one die go in order.
        bit older = 0;
        for (int j = 0; j < i; j++) if (pend[j].op.ldie == pend[i].op.ldie) older = 1;
        if (older || !eligible(pend[i])) continue;
        cur = pend[i];
        pend.delete(i);
        present(cur);
        cur_v = 1;
        break;
      end
    end
    vif.op_valid = cur_v;
    vif.op = cur_v ? cur.op : '0;
  endfunction

  function void sample_op();
    if (!vif.rst_n) begin
      in_reset = 1;
      if (vif.op_ev_valid) err("event during reset");
      if (vif.dec_job_valid || vif.buf_req_valid || vif.free_valid || vif.nxt_slot_valid)
        err("request valid during reset");
      if (phy.vif.req.we != 0 || phy.vif.req.re != 0 || phy.vif.req.ce_n != '1)
        err("PHY strobes or chip enable active during reset");
      return;
    end
    in_reset = 0;
    if (cur_v && vif.op_ready) begin
      cur.accepted = 1;
      cur.t_acc = cyc;
      outq[cur.op.ldie].push_back(cur);
      cur_v = 0;
    end
    if (vif.op_ev_valid) on_event(vif.op_ev);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Issue: slots, chain, expected values
  // ---------------------------------------------------------------------------------------
  function void issue(idn_chan_op_rec r);
    n_ops++;
    pend.push_back(r);
  endfunction

  function void present(idn_chan_op_rec r);
    idn_nand_die d = phy.die[r.op.ldie];
    int unsigned a = area_bytes(r.op.t);
    r.presented = 1;
    r.t_pres = cyc;
    if (r.op.kind == IDN_NOP_READ || r.op.kind == IDN_NOP_PROGRAM) begin
      for (int k = 0; k < r.nsect; k++) begin
        int j = $urandom_range(pool.size() - 1);
        r.slots.push_back(pool[j]);
        pool.delete(j);
      end
      for (int k = 0; k < r.nsect; k++)
      nxt.next[int'(r.slots[k])] = (k + 1 < r.nsect) ? idn_slot_t'(r.slots[k+1]) : nxt.dead;
      r.op.head_slot = r.slots[0];
      // A two-plane program merged from two commands carries one chain per plane: plane 1's
      // chain starts at head_slot_p1 (idn_op_t).
      if (r.op.kind == IDN_NOP_PROGRAM && (&r.op.plane_mask) && r.op.tag[0] != r.op.tag[1]) begin
        for (int k = 1; k < r.nsect; k++) begin
          if (r.planes[k] == 1 && r.planes[k-1] == 0) begin
            nxt.next[int'(r.slots[k-1])] = nxt.dead;
            r.op.head_slot_p1 = r.slots[k];
          end
        end
      end
    end
    if (trace) begin
      string sl = "";
      foreach (r.slots[k]) sl = {sl, $sformatf(" %0d", r.slots[k])};
      idn_nand_log::info("chan", $sformatf("present %s slots%s", r.str(), sl));
    end
    if (r.op.kind == IDN_NOP_READ) begin
      byte unsigned pg[2][];
      logic [31:0] lvl_save;
      bit lvl_had;
      int faddr = int'(ctl.opt[IDN_OPT_RETRY_FADDR].code);
      // A retry re-read senses at the level of its retry table entry.
      lvl_had  = d.feat.exists(faddr);
      lvl_save = d.feature(faddr);
      if (r.op.retry) d.feat[faddr] = ctl.retry_tab[r.op.retry_idx];
      for (int p = 0; p < 2; p++) if (r.op.plane_mask[p]) d.sense(r.op.block, p, r.op.page, pg[p]);
      if (r.op.retry) begin
        if (lvl_had) d.feat[faddr] = lvl_save;
        else d.feat.delete(faddr);
      end
      for (int k = 0; k < r.nsect; k++) begin
        idn_nand_page e = new(a);
        int unsigned  z = 0;
        for (int unsigned i = 0; i < a; i++) begin
          e.b[i] = pg[r.planes[k]][r.idxs[k]*a+i];
          z += 8 - $countones(e.b[i]);
        end
        r.area.push_back(e);
        r.exp_zero.push_back(z);
        bufm.allowed[int'(r.slots[k])] = 1;
        read_owner[int'(r.slots[k])]   = r;
      end
    end
    if (r.op.kind == IDN_NOP_PROGRAM) begin
      for (int k = 0; k < r.nsect; k++) begin
        bufm.write_bytes(r.slots[k], r.area[k].b);
        prog_owner[int'(r.slots[k])] = r;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------
  function bit wants(idn_chan_op_rec r, idn_pkg::idn_ev_e ev);
    case (ev)
      IDN_EV_DATA_DONE:
      return (r.op.kind == IDN_NOP_READ || r.op.kind == IDN_NOP_PROGRAM ||
              r.op.kind == IDN_NOP_ERASE) && r.n_dd == 0;
      IDN_EV_OP_DONE:
      return r.n_od == 0 && r.op.kind != IDN_NOP_SUSPEND && r.op.kind != IDN_NOP_RESUME;
      IDN_EV_TIMEOUT: return r.n_to == 0;
      IDN_EV_SUSPENDED: return r.op.kind == IDN_NOP_SUSPEND && r.n_susp == 0;
      IDN_EV_RESUMED: return r.op.kind == IDN_NOP_RESUME && r.n_res == 0;
      default: return 0;
    endcase
  endfunction

  function void on_event(idn_pkg::idn_op_ev_t e);
    idn_chan_op_rec r;
    int d = e.ldie;
    if (e.ev == IDN_EV_RESET_DONE) begin
      n_rst_done++;
      t_rst_done = cyc;
      return;
    end
    if (e.ev == IDN_EV_CUT) begin
      err("CUT event from a channel (scheduler event)");
      return;
    end
    if (d >= ND) begin
      err($sformatf("event %s for die %0d", e.ev.name(), d));
      return;
    end
    // The oldest outstanding operation of the die that expects the event and has the kind
    // and tags of the event; failing that, the oldest that expects it (reported below).
    r = null;
    foreach (outq[d][i]) begin
      if (r == null && wants(
              outq[d][i], e.ev
          ) && outq[d][i].op.kind == e.kind && outq[d][i].op.tag == e.tag)
        r = outq[d][i];
    end
    // A read may report OP_DONE after it is complete (data out and jobs queued).
    if (r == null && e.ev == IDN_EV_OP_DONE) begin
      foreach (late_ok[d][i]) begin
        if (late_ok[d][i].n_od == 0 && late_ok[d][i].op.kind == e.kind &&
            late_ok[d][i].op.tag == e.tag) begin
          r = late_ok[d][i];
          late_ok[d].delete(i);
          break;
        end
      end
    end
    if (r == null) begin
      foreach (outq[d][i]) begin
        if (wants(outq[d][i], e.ev)) begin
          r = outq[d][i];
          break;
        end
      end
    end
    // An aborted read may still report its end, in any form, after the test gave it up.
    if (r == null && (e.ev == IDN_EV_DATA_DONE || e.ev == IDN_EV_OP_DONE)) begin
      foreach (aborted[i]) begin
        if (aborted[i].op.ldie == d && aborted[i].op.kind == e.kind && aborted[i].op.tag == e.tag)
          return;
      end
    end
    if (r == null) begin
      err($sformatf(
          "event %s (kind %s) on die %0d matches no operation", e.ev.name(), e.kind.name(), d));
      return;
    end
    if (e.kind != r.op.kind)
      err($sformatf("%s: event %s kind %s", r.str(), e.ev.name(), e.kind.name()));
    if (e.plane_mask != r.op.plane_mask || e.tag != r.op.tag)
      err($sformatf(
          "%s: event %s planes %b tags %02X/%02X",
          r.str(),
          e.ev.name(),
          e.plane_mask,
          e.tag[1],
          e.tag[0]
          ));
    case (e.ev)
      IDN_EV_DATA_DONE: begin
        r.n_dd++;
        r.t_dd = cyc;
      end
      IDN_EV_OP_DONE: begin
        r.n_od++;
        if (r.op.kind == IDN_NOP_PROGRAM || r.op.kind == IDN_NOP_ERASE) begin
          if (e.fail_planes != r.exp_fail || e.nstat[IDN_NST_FAIL] != |r.exp_fail)
            err($sformatf(
                "%s: fail planes %b status %02X, fail planes %b expected",
                r.str(),
                e.fail_planes,
                e.nstat,
                r.exp_fail
                ));
        end
        if (r.chk_result && e.result != r.exp_result)
          err($sformatf("%s: result %08X, %08X expected", r.str(), e.result, r.exp_result));
      end
      IDN_EV_TIMEOUT: begin
        r.n_to++;
        if (!r.expect_timeout) err($sformatf("%s: unexpected timeout", r.str()));
      end
      IDN_EV_SUSPENDED: r.n_susp++;
      IDN_EV_RESUMED: r.n_res++;
      default: ;
    endcase
    try_retire(r);
  endfunction

  // Slot k of a read: the descrambled area (raw: as read), then zero padding to the word
  // boundary. The testbench plays the DMA: the slot returns to the pool once checked.
  function void check_slot(idn_chan_op_rec r, int k);
    int unsigned a, wb, n;
    logic [7:0] got[];
    byte unsigned exp[];
    int unsigned bad;
    // Slot contents: the descrambled area, then zero padding to the word boundary.
    a   = area_bytes(r.op.t);
    wb  = CFG.AXI_DW / 8;
    n   = (a + wb - 1) / wb * wb;
    exp = new[n];
    foreach (exp[i]) exp[i] = (i < a) ? r.area[k].b[i] : 8'h00;
    if (ctl.scr_en && !r.op.raw)
      idn_scrambler::apply(exp, a, idn_scrambler::seed(
                           gdie(r.op.ldie), r.op.block, r.op.page, r.sects[k]));
    bufm.read_bytes(r.slots[k], n, got);
    bad = 0;
    foreach (exp[i]) if (got[i] !== exp[i]) bad++;
    if (bad != 0) begin
      int f = -1;
      foreach (exp[i]) if (f < 0 && got[i] !== exp[i]) f = i;
      err($sformatf(
          "%s: sector %0d slot %0d: %0d of %0d bytes differ, first at %0d (%02X, %02X expected)",
          r.str(),
          r.sects[k],
          r.slots[k],
          bad,
          n,
          f,
          got[f],
          exp[f]
          ));
    end
    // The testbench plays the DMA: the slot returns to the pool once checked.
    bufm.allowed.delete(int'(r.slots[k]));
    read_owner.delete(int'(r.slots[k]));
    pool.push_back(r.slots[k]);
  endfunction

  function void on_job(idn_pkg::idn_dec_job_t j);
    idn_chan_op_rec r;
    int k;
    idn_atag_t at;
    if (!read_owner.exists(int'(j.slot))) begin
      err($sformatf("decode job for slot %0d, which holds no read sector", j.slot));
      return;
    end
    r = read_owner[int'(j.slot)];
    k = -1;
    foreach (r.slots[i]) if (r.slots[i] == j.slot) k = i;
    if (r.got_job[k]) err($sformatf("%s: second decode job for slot %0d", r.str(), j.slot));
    r.got_job[k] = 1;
    r.n_jobs++;
    at = idn_make_atag(IDN_DIE_W'(gdie(r.op.ldie)), r.op.block, r.op.page, IDN_SECT_W'(r.sects[k]));
    if (j.tag != r.op.tag[r.planes[k]] || j.sect != r.sects[k] || j.t != r.op.t ||
        j.atag != at || j.ch != 0)
      err($sformatf(
          "%s: job slot %0d tag %02X sect %0d t %0d atag %08X ch %0d; %s %02X sect %0d atag %08X",
          r.str(),
          j.slot,
          j.tag,
          j.sect,
          j.t,
          j.atag,
          j.ch,
          "expected tag",
          r.op.tag[r.planes[k]],
          r.sects[k],
          at
          ));
    if (j.drop) begin
      // A sector cut or discarded by an abort: no data to check, the slot goes back.
      r.n_drop++;
      if (!r.aborted_tag[r.planes[k]])
        err($sformatf(
            "%s: dropped decode job for sector %0d of a tag not aborted", r.str(), r.sects[k]));
      bufm.allowed.delete(int'(r.slots[k]));
      read_owner.delete(int'(r.slots[k]));
      pool.push_back(r.slots[k]);
      try_retire(r);
      return;
    end
    if (j.zero_cnt != r.exp_zero[k])
      err($sformatf(
          "%s: sector %0d zero count %0d, %0d expected",
          r.str(),
          r.sects[k],
          j.zero_cnt,
          r.exp_zero[k]
          ));
    check_slot(r, k);
    try_retire(r);
  endfunction

  // A raw read need not queue decode jobs: raw_wait cycles after its DATA_DONE, the slots
  // that got no job are checked as they are and the read retires.
  function void raw_reads();
    foreach (outq[d]) begin
      foreach (outq[d][i]) begin
        idn_chan_op_rec r = outq[d][i];
        if (r.op.kind != IDN_NOP_READ || !r.op.raw || r.n_dd == 0 || cyc - r.t_dd < raw_wait)
          continue;
        for (int k = 0; k < r.nsect; k++) begin
          if (r.got_job[k]) continue;
          r.got_job[k] = 1;
          r.n_jobs++;
          check_slot(r, k);
        end
        try_retire(r);
        return;  // the queue changed
      end
    end
  endfunction

  // Pulse abort for a tag in the next cycle.
  function void abort(idn_pkg::idn_tag_t tag);
    abort_req = 1;
    abort_req_tag = tag;
    foreach (outq[d])
    foreach (outq[d][i])
    for (int p = 0; p < 2; p++) if (outq[d][i].op.tag[p] == tag) outq[d][i].aborted_tag[p] = 1;
  endfunction

  // Give up an aborted read: it leaves the die's queue; its late events are accepted and its
  // late decode jobs still checked.
  function void give_up(idn_chan_op_rec r);
    if (r.done) return;
    r.done   = 1;
    r.t_done = cyc;
    n_retired++;
    foreach (outq[r.op.ldie][i]) begin
      if (outq[r.op.ldie][i] == r) begin
        outq[r.op.ldie].delete(i);
        break;
      end
    end
    aborted.push_back(r);
  endfunction

  function void on_free(idn_pkg::idn_free_req_t f);
    if (trace) idn_nand_log::info("chan", $sformatf("free slot %0d prog %0d", f.slot, f.prog));
    if (!prog_owner.exists(int'(f.slot))) begin
      err($sformatf("free of slot %0d, which holds no program sector", f.slot));
      return;
    end
    if (!f.prog) err($sformatf("free of program slot %0d without the program flag", f.slot));
    prog_owner.delete(int'(f.slot));
    pool.push_back(f.slot);
  endfunction

  function void try_retire(idn_chan_op_rec r);
    bit fin;
    case (r.op.kind)
      IDN_NOP_READ: fin = (r.n_dd != 0 && r.n_jobs == r.nsect) || r.n_to != 0;
      IDN_NOP_SUSPEND: fin = r.n_susp != 0 || r.n_to != 0;
      IDN_NOP_RESUME: fin = r.n_res != 0 || r.n_to != 0;
      default: fin = r.n_od != 0 || r.n_to != 0;
    endcase
    if (!fin || r.done) return;
    r.done   = 1;
    r.t_done = cyc;
    n_retired++;
    foreach (outq[r.op.ldie][i]) begin
      if (outq[r.op.ldie][i] == r) begin
        outq[r.op.ldie].delete(i);
        break;
      end
    end
    if (r.op.kind == IDN_NOP_READ && r.n_od == 0) begin
      late_ok[r.op.ldie].push_back(r);
      if (late_ok[r.op.ldie].size() > 8) void'(late_ok[r.op.ldie].pop_front());
    end
    if (r.n_to == 0 && r.op.kind == IDN_NOP_PROGRAM) check_program(r);
    if (r.n_to == 0 && r.op.kind == IDN_NOP_ERASE) check_erase(r);
    if (r.expect_timeout && r.n_to == 0) err($sformatf("%s: completed, timeout expected", r.str()));
  endfunction

  function void check_program(idn_chan_op_rec r);
    idn_nand_die d = phy.die[r.op.ldie];
    int unsigned a = area_bytes(r.op.t);
    if (r.op.kind == IDN_NOP_PROGRAM && r.n_dd != 1)
      err($sformatf("%s: %0d DATA_DONE events", r.str(), r.n_dd));
    for (int k = 0; k < r.nsect; k++) begin
      byte unsigned exp[];
      int unsigned bad = 0;
      if (r.exp_fail[r.planes[k]]) continue;
      exp = new[a];
      foreach (exp[i]) exp[i] = r.area[k].b[i];
      if (ctl.scr_en && !r.op.raw)
        idn_scrambler::apply(exp, a, idn_scrambler::seed(
                             gdie(r.op.ldie), r.op.block, r.op.page, r.sects[k]));
      for (int unsigned i = 0; i < a; i++)
      if (d.peek(r.op.block, r.planes[k], r.op.page, r.idxs[k] * a + i) != exp[i]) bad++;
      if (bad != 0)
        err($sformatf(
            "%s: sector %0d: %0d of %0d bytes in the die differ", r.str(), r.sects[k], bad, a));
    end
  endfunction

  // An erase reports one DATA_DONE (its confirm D0h issued) before its OP_DONE (sequencer
  // chapter, Events), then every page of its planes is erased unless the plane failed.
  function void check_erase(idn_chan_op_rec r);
    idn_nand_die d = phy.die[r.op.ldie];
    if (r.n_dd != 1) err($sformatf("%s: %0d DATA_DONE events", r.str(), r.n_dd));
    for (int p = 0; p < 2; p++) begin
      if (!r.op.plane_mask[p] || r.exp_fail[p]) continue;
      for (int unsigned pg = 0; pg < (1 << ctl.page_bits); pg++)
      if (!d.page_erased(r.op.block, p, pg))
        err($sformatf("%s: page %0d of plane %0d not erased", r.str(), pg, p));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------------------
  function bit idle();
    if (pend.size() != 0 || cur_v) return 0;
    foreach (outq[d]) if (outq[d].size() != 0) return 0;
    return 1;
  endfunction

  task wait_idle(longint limit = 2000000);
    longint t0 = cyc;
    while (!idle() && cyc - t0 < limit) @(negedge vif.clk);
    if (!idle()) begin
      err($sformatf("operations still outstanding after %0d cycles", limit));
      foreach (outq[d])
      foreach (outq[d][i])
      err($sformatf(
          "outstanding: %s (dd %0d od %0d jobs %0d)",
          outq[d][i].str(),
          outq[d][i].n_dd,
          outq[d][i].n_od,
          outq[d][i].n_jobs
          ));
    end
    // Program slots are freed shortly after their data went in.
    t0 = cyc;
    while (prog_owner.size() != 0 && cyc - t0 < 20000) @(negedge vif.clk);
    if (prog_owner.size() != 0) err($sformatf("%0d program slots never freed", prog_owner.size()));
  endtask

  // Forget everything in flight (reset under traffic) and power the dies up again.
  function void flush();
    n_ops = n_retired;
    pend.delete();
    cur_v = 0;
    foreach (outq[d]) outq[d].delete();
    foreach (late_ok[d]) late_ok[d].delete();
    aborted.delete();
    pool.delete();
    for (int unsigned s = 0; s < CFG.BUF_SECTORS; s++) pool.push_back(s);
    prog_owner.delete();
    read_owner.delete();
    bufm.allowed.delete();
    nxt.next.delete();
    dsink.got.delete();
    fsink.got.delete();
    foreach (phy.die[d]) phy.die[d].power_on();
  endfunction
endclass

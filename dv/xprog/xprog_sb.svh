// xprog_sb: scoreboard and model of the XOR program side (DMA chapter, Program fetch: XOR
//   stream 0 and the parity fill; XOR engine chapter, Integration; the context read selector).
// Function: samples every port of the cluster one time unit before each rising edge, after the
//   models have sampled theirs (they drive at the falling edge), and checks:
//   * slot words: each written once, at its sector's slot and word, with the host word of its
//     scatter-list offset (plain and accumulating programs) or the context word of the fill's
//     read-out (parity programs, in context order); nothing is read for a parity program;
//   * stream 0: the words of accumulating programs in the order they were written into the
//     slots (no word lost, duplicated or reordered), with context, dense sector, word and data;
//     last on the final word of a program not in error; a failed accumulate without it ends
//     with a poison (no cancel) and then a zero word with last before it retires;
//   * credits: the words of the accumulating sectors started (a read presented) and not yet
//     taken by the engine stay within the FIFO's XSECTS sectors; the largest sum is reported;
//   * aborts and errors: no read request and no new parity sector after the mark (plus SLACK);
//     the outcome (prog_ready error flag, PROG_READY or AXI_ERR / XOR_POISON and DRAINED,
//     chain frees) matches the marks; encode jobs only for whole sectors;
//   * the selector: one read-out at a time in the order the reads were taken, each beat routed
//     to the requester of its read, at most RDSEL_DEPTH reads outstanding, a requester never
//     passed over twice while it waits (round robin), requests held until taken; a fill's
//     context read only after the previous fill ended.
class xprog_sb;
  typedef struct {
    int        prog;
    int        k;
    int        w;
    buf_word_t data;
    int        last;  // 0, 1, or 2: either (an abort or error mark within SLACK)
  } s0_t;

  virtual idn_xprog_if vif;
  string name;
  int errors;
  string first_err;
  bit trace;
  xprog_prog_rec progs[$];
  int slot_owner[int];
  int unit_owner[longint];  // host unit -> program * 64 + ordinal
  bit err_unit[longint];
  bit tag_stop[int];
  int tag_prog[int];  // tag -> program in the DMA
  int pres_prog;  // program whose fetch is presented (-1: none)
  int par_q[$];  // parity programs accepted, their context read not yet taken
  s0_t s0_exp[$];
  xprog_sweep sweeps[$];
  int sweep_q[$];  // reads taken, not yet read out
  int req_q[2][$];
  bit ctx_poison[NCTX];  // the engine's context is poisoned
  // Per context: poisons, end words, failed accumulates without their last word that
  // retired and that ended (a poison and an end word name only the context, so they are
  // counted per context: each such accumulate poisons before its end word and its retire).
  int n_pois[NCTX];
  longint unsigned last_pois_cycle[NCTX];
  int n_endw[NCTX];
  int n_ret_need[NCTX];
  int n_closed_need[NCTX];
  int opt_poison[NCTX];  // failed accumulates whose last word went
  // request stability
  bit rd_held;
  mem_req_t rd_held_q;
  bit s0_held;
  idn_xor_sw_t s0_held_q;
  buf_word_t s0_held_d;
  bit rs_held[2];
  logic [1:0] rs_held_ctx[2];
  int rs_wait[2];  // grants to the other while this one waited
  // statistics
  int n_s0;
  int n_end;
  int n_poison;
  int n_fill_words;
  int n_sweeps[2];
  int n_sweep_poison;
  int max_open;  // most stream-0 words reserved
  int n_aborts;
  int n_ok;
  int n_err;
  int n_rd_req;
  int max_rs_wait;
  int max_q;  // most context reads taken and not yet read out
  int n_both_wait;  // cycles both requesters waited for a grant

  function new(virtual idn_xprog_if vif, string name);
    this.vif  = vif;
    this.name = name;
    trace     = $test$plusargs("trace");
    pres_prog = -1;
  endfunction

  function void log(string msg);
    if (trace) $display("TRACE %0d: %s", vif.cycle, msg);
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR %s cycle %0d: %s", name, vif.cycle, msg);
    if (errors == 1) first_err = $sformatf("cycle %0d: %s", vif.cycle, msg);
    if (errors >= MAX_ERRORS) begin
      vif.test_done = 1'b1;
      $display("IDN-TEST FAIL %s: %0d errors, first at %s", name, errors, first_err);
      $fatal(1, "too many errors");
    end
  endfunction

  // Reset: everything in flight is gone; records not closed are dropped.
  function void reset();
    foreach (progs[i]) if (!progs[i].closed) progs[i].closed = 1'b1;
    slot_owner.delete();
    unit_owner.delete();
    err_unit.delete();
    tag_stop.delete();
    tag_prog.delete();
    pres_prog = -1;
    par_q.delete();
    s0_exp.delete();
    foreach (sweeps[i]) begin
      sweeps[i].done    = 1'b1;
      sweeps[i].dropped = 1'b1;
    end
    sweep_q.delete();
    req_q[0].delete();
    req_q[1].delete();
    foreach (n_pois[i]) begin
      n_pois[i]        = 0;
      n_endw[i]        = 0;
      n_ret_need[i]    = 0;
      n_closed_need[i] = 0;
      opt_poison[i]    = 0;
    end
    rd_held = 1'b0;
    s0_held = 1'b0;
    rs_held[0] = 1'b0;
    rs_held[1] = 1'b0;
    rs_wait[0] = 0;
    rs_wait[1] = 0;
  endfunction

  function int add_prog(idn_prog_fetch_t f, idn_sgl_t s, kind_e kind, int slots[$]);
    xprog_prog_rec r;
    r = new(progs.size(), f, s, kind, slots);
    progs.push_back(r);
    foreach (slots[k]) slot_owner[slots[k]] = r.idx;
    if (kind != K_PAR) begin
      for (int k = 0; k < r.nsec; k++) begin
        for (int w = 0; w < DATA_WORDS; w++) begin
          bit ok;
          longint unsigned a;
          a = r.host_addr(k, w, ok);
          if (!ok) fail($sformatf("bench: %s has no host range for sector %0d", r.name(), k));
          unit_owner[a/WB] = r.idx * 64 + k;
        end
      end
    end
    return r.idx;
  endfunction

  function void mark_err_unit(longint unsigned a);
    err_unit[a/WB] = 1'b1;
  endfunction

  function bit open_prog(int idx);
    return progs[idx].accepted && !progs[idx].closed;
  endfunction

  // Stream-0 words reserved as far as the ports show: each sector of an accumulating program
  // not in error reserves its words when its first read is presented, and each word taken by
  // the engine returns one (words of pieces not issued return too, only in error).
  function int open_words();
    int n = 0;
    foreach (progs[i]) begin
      if (progs[i].kind != K_ACC || !open_prog(i) || progs[i].in_error()) continue;
      for (int k = 0; k < progs[i].nsec; k++) begin
        if (progs[i].rd_seen[k]) n += DATA_WORDS - progs[i].s0_taken[k];
      end
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // One sample per cycle, one time unit before the rising edge.
  // ---------------------------------------------------------------------------------------
  task run();
    forever begin
      @(negedge vif.clk);
      #4;
      if (!vif.rst_n) begin
        reset_outputs_check();
        reset();
      end else begin
        step();
      end
    end
  endtask

  function void reset_outputs_check();
    if (vif.rd_req_valid || vif.bufw_req_valid || vif.nxt_valid || vif.free_valid ||
        vif.enc_job_valid || vif.prog_ready_valid || vif.dma_ev_valid || vif.sgl_valid ||
        vif.xsw0_valid || vif.xpoison_valid || vif.rs_valid[1] || vif.fe_valid ||
        (vif.ro_valid_r != 2'b00)) begin
      fail("a valid output of the cluster is high during reset");
    end
  endfunction

  function void step();
    longint unsigned c;
    c = vif.cycle + 1;  // the rising edge about to come
    // 1. fetch acceptance, aborts and command acceptance
    if (vif.prog_fetch_valid && vif.prog_fetch_ready) fetch_accept(c);
    if (vif.cmd_valid) tag_stop[vif.cmd_tag] = 1'b0;
    if (vif.abort_valid) abort(vif.abort_tag, c);
    // 2. AXI read requests
    rd_req_step(c);
    // 3. slot writes (before stream 0: a word is pushed one cycle after its write)
    if (vif.bufw_req_valid && vif.bufw_req_ready) buf_write(vif.bufw_req, c);
    // 4. poison, then stream 0
    if (vif.xpoison_valid) poison(vif.xpoison, c);
    s0_step(c);
    // 5. codec, frees, program ready, events
    if (vif.enc_job_valid && vif.enc_job_ready) enc_job(vif.enc_job, c);
    if (vif.enc_done_valid && vif.enc_done_ready) enc_done(vif.enc_done);
    if (vif.free_valid && vif.free_ready) free(vif.free, c);
    if (vif.prog_ready_valid) prog_ready(vif.prog_ready_tag, vif.prog_ready_err, c);
    if (vif.dma_ev_valid && vif.dma_ev_ready) dma_ev(vif.dma_ev, c);
    // 6. the read-out beats, then the context read selector (a read taken in the cycle of
    //    the last beat of another finds that one gone)
    rs_out0 = sweep_q.size();
    ro_step(c);
    rs_step(c);
    foreach (progs[i]) if (open_prog(i)) try_close(progs[i], c);
  endfunction

  function void fetch_accept(longint unsigned c);
    xprog_prog_rec r;
    if (pres_prog < 0) begin
      fail("fetch accepted while the bench presents none");
      return;
    end
    r                 = progs[pres_prog];
    r.accepted        = 1'b1;
    r.acc_cycle       = c;
    tag_prog[r.f.tag] = r.idx;
    if (r.kind == K_PAR) par_q.push_back(r.idx);
    foreach (par_q[i]) begin
      if (!open_prog(par_q[i])) begin
        par_q.delete(i);
        break;
      end
    end
    if (tag_stop.exists(r.f.tag) && tag_stop[r.f.tag]) begin
      r.aborted     = 1'b1;
      r.abort_cycle = c;
    end
    log($sformatf("fetch accepted: %s", r.name()));
    for (int j = 0; j < IDN_SEGS; j++) begin
      log($sformatf(
          "  segment %0d: %h, %0d units", j, longint'(r.sgl.seg[j].addr) << 6, r.sgl.seg[j].len));
    end
    pres_prog = -1;
  endfunction

  function void abort(idn_tag_t tag, longint unsigned c);
    n_aborts++;
    tag_stop[tag] = 1'b1;
    if (tag_prog.exists(tag) && open_prog(tag_prog[tag])) begin
      xprog_prog_rec r;
      r = progs[tag_prog[tag]];
      if (!r.aborted) begin
        r.aborted     = 1'b1;
        r.abort_cycle = c;
        log($sformatf("abort of %s", r.name()));
      end
    end
  endfunction

  function void rd_req_step(longint unsigned c);
    mem_req_t q;
    int o0, p, k;
    xprog_prog_rec r;
    q = vif.rd_req;
    if (rd_held && !vif.rd_req_valid) fail("read request withdrawn before it was taken");
    if (rd_held && vif.rd_req_valid && (q != rd_held_q)) fail("read request changed while held");
    if (vif.rd_req_valid && !rd_held) begin
      // A new request presented in this cycle.
      n_rd_req++;
      log($sformatf("read request %h %0d beats ctx %h", q.addr, q.beats, q.ctx));
      if (!unit_owner.exists(q.addr / WB)) begin
        fail($sformatf(
             "read request %h outside every plain or accumulating program's %s",
             q.addr,
             "host range (a parity program reads nothing)"
             ));
      end else begin
        o0 = unit_owner[q.addr/WB];
        p  = o0 / 64;
        k  = o0 % 64;
        r  = progs[p];
        for (int i = 0; i < q.beats; i++) begin
          longint unsigned a;
          a = q.addr + i * WB;
          if (!unit_owner.exists(a / WB) || unit_owner[a/WB] != o0) begin
            fail($sformatf(
                 "read request %h, %0d beats: beat %0d leaves sector %0d of %s (%s)",
                 q.addr,
                 q.beats,
                 i,
                 k,
                 r.name(),
                 unit_owner.exists(
                     a / WB
                 ) ? $sformatf(
                     "it is sector %0d of program %0d", unit_owner[a/WB] % 64, unit_owner[a/WB] / 64
                 ) : "no program's"
                 ));
            break;
          end
        end
        if (!open_prog(p)) begin
          fail($sformatf("read request %h for %s, which is not in the DMA", q.addr, r.name()));
        end else if (r.in_error() && (c > r.mark_cycle() + SLACK)) begin
          fail($sformatf(
               "read request %h (sector %0d) of %s presented at %0d, in error since %0d",
               q.addr,
               k,
               r.name(),
               c,
               r.mark_cycle()
               ));
        end
        if (!r.rd_seen[k]) begin
          r.rd_seen[k] = 1'b1;
          if (r.kind == K_ACC) begin
            int n;
            n = open_words();
            if (n > max_open) max_open = n;
            if (n > XSECTS * DATA_WORDS) begin
              fail($sformatf(
                   "%0d stream-0 words reserved by started sectors, above %s %0d",
                   n,
                   "the stream FIFO's",
                   XSECTS * DATA_WORDS
                   ));
            end
          end
        end
      end
    end
    rd_held   = vif.rd_req_valid && !vif.rd_req_ready;
    rd_held_q = q;
  endfunction

  function void buf_write(buf_req_t q, longint unsigned c);
    xprog_prog_rec r;
    int k;
    int key;
    if (!q.we) begin
      fail("buffer write port request without we");
      return;
    end
    if (!slot_owner.exists(q.slot) || !open_prog(slot_owner[q.slot])) begin
      fail($sformatf("slot write to slot %0d word %0d of no program in the DMA", q.slot, q.word));
      return;
    end
    r = progs[slot_owner[q.slot]];
    k = -1;
    foreach (r.slots[i]) if (r.slots[i] == q.slot) k = i;
    if (q.word >= DATA_WORDS) begin
      fail($sformatf("slot write to word %0d of %s: past the sector data", q.word, r.name()));
      return;
    end
    key = k * 256 + q.word;
    if (r.wr.exists(key)) begin
      fail($sformatf("sector %0d word %0d of %s written twice", k, q.word, r.name()));
      return;
    end
    if (r.kind == K_PAR) begin
      fill_write(r, k, q, c);
    end else begin
      bit ok;
      longint unsigned a;
      a = r.host_addr(k, q.word, ok);
      if (err_unit.exists(a / WB)) begin
        if (!r.err_axi) begin
          r.err_axi   = 1'b1;
          r.err_cycle = c;
          log($sformatf("error beat written: %s", r.name()));
        end
      end else if (q.wdata !== host_word(a)) begin
        fail($sformatf(
             "sector %0d word %0d of %s (slot %0d): data is not the host word at %h",
             k,
             q.word,
             r.name(),
             q.slot,
             a
             ));
      end
    end
    r.wr[key] = 1'b1;
    r.nwr++;
    r.last_wr_cycle = c;
    if (r.kind == K_ACC) begin
      s0_t e;
      e.prog = r.idx;
      e.k    = k;
      e.w    = q.word;
      e.data = q.wdata;
      if (r.nwr != r.total_words()) e.last = 0;
      else if (!r.in_error()) e.last = 1;
      else if (r.mark_cycle() + SLACK >= c) e.last = 2;
      else e.last = 0;
      s0_exp.push_back(e);
    end
  endfunction

  // A parity program's slot word: a word of the fill's read-out, in context order; after an
  // abort only the sector being filled is completed.
  function void fill_write(xprog_prog_rec r, int k, buf_req_t q, longint unsigned c);
    int unsigned kw;
    kw = r.dense[k] * DATA_WORDS + q.word;
    n_fill_words++;
    if (r.sweep < 0) begin
      foreach (sweeps[i]) begin
        if (sweeps[i].req == 1 && !sweeps[i].poison && sweeps[i].prog < 0 &&
            sweeps[i].take_cycle >= r.acc_cycle && q.wdata === sweeps[i].word(
                kw
            )) begin
          r.sweep        = i;
          sweeps[i].prog = r.idx;
          break;
        end
      end
      if (r.sweep < 0) begin
        fail($sformatf(
             "sector %0d word %0d of %s: no read-out of the fill has this word", k, q.word, r.name()
             ));
        return;
      end
      if (sweeps[r.sweep].ctx != r.sgl.xctl.ctx) begin
        fail($sformatf("%s filled from a read of context %0d", r.name(), sweeps[r.sweep].ctx));
      end
    end
    if (sweeps[r.sweep].poison || q.wdata !== sweeps[r.sweep].word(kw)) begin
      fail($sformatf(
           "sector %0d word %0d of %s: not context word %0d of its read-out %0d",
           k,
           q.word,
           r.name(),
           kw,
           r.sweep
           ));
    end
    // Context order: the fill writes the selected sectors' words as the read-out sends them.
    foreach (r.wr[key]) begin
      int unsigned pk;
      pk = r.dense[key/256] * DATA_WORDS + key % 256;
      if (pk > kw) begin
        fail($sformatf(
             "sector %0d word %0d of %s written after context word %0d", k, q.word, r.name(), pk));
        break;
      end
    end
    // After the abort's cut at most one sector is written: the one the fill was on (its
    // first word may still be to come when the cut falls: the sector is started by the
    // issuer before the read-out reaches it).
    if (r.in_error() && (c > r.mark_cycle() + SLACK)) begin
      if (r.cut_sect < 0) r.cut_sect = k;
      else if (r.cut_sect != k) begin
        fail($sformatf(
             "%s writes sector %0d at %0d, in error since %0d: a second sector %s",
             r.name(),
             k,
             c,
             r.mark_cycle(),
             "after the cut"
             ));
      end
    end
  endfunction

  // A poison names only its context: it is counted per context and claimed by the end word
  // of a failed accumulate of that context (the order of the two on one context is all the
  // engine needs: the poison before the count falls).
  function void poison(idn_xor_poison_t p, longint unsigned c);
    bit any;
    n_poison++;
    if (p.cancel) fail($sformatf("stream-0 poison of context %0d with cancel", p.ctx));
    any = 1'b0;
    foreach (progs[i]) begin
      if (progs[i].kind == K_ACC && open_prog(
              i
          ) && progs[i].in_error() && progs[i].sgl.xctl.ctx == p.ctx) begin
        any = 1'b1;
      end
    end
    if (!any)
      fail($sformatf("poison of context %0d with no failed accumulating program of it", p.ctx));
    n_pois[p.ctx%NCTX]++;
    last_pois_cycle[p.ctx%NCTX] = c;
    log($sformatf("poison of context %0d", p.ctx));
  endfunction

  // Poisons of context x taken before cycle c (at most one per cycle).
  function int pois_before(int x, longint unsigned c);
    return n_pois[x] - ((n_pois[x] != 0 && last_pois_cycle[x] == c) ? 1 : 0);
  endfunction

  function void s0_step(longint unsigned c);
    idn_xor_sw_t sw;
    buf_word_t   d;
    sw = vif.xsw0;
    d  = vif.xsw0_data;
    if (s0_held && !vif.xsw0_valid) fail("stream-0 word withdrawn before it was taken");
    if (s0_held && vif.xsw0_valid && (sw != s0_held_q || d !== s0_held_d)) begin
      fail("stream-0 word changed while held");
    end
    s0_held   = vif.xsw0_valid && !vif.xsw0_ready;
    s0_held_q = sw;
    s0_held_d = d;
    if (vif.xsw0_valid && vif.xsw0_ready) s0_word(sw, d, c);
  endfunction

  function void s0_word(idn_xor_sw_t sw, buf_word_t d, longint unsigned c);
    xprog_prog_rec r;
    s0_t e;
    n_s0++;
    // The end word of a failed accumulate: zero data with last, behind its other words.
    if (sw.last && (d == '0)) begin
      int best;
      best = -1;
      foreach (progs[i]) begin
        if (progs[i].kind == K_ACC && open_prog(
                i
            ) && progs[i].in_error() && !progs[i].end_word && !progs[i].stream_last &&
                progs[i].sgl.xctl.ctx == sw.ctx) begin
          bit pend = 1'b0;
          foreach (s0_exp[j]) if (s0_exp[j].prog == i) pend = 1'b1;
          if (!pend) begin
            best = i;
            break;
          end
        end
      end
      if (best >= 0) begin
        int x;
        x = sw.ctx % NCTX;
        n_end++;
        n_endw[x]++;
        if (n_endw[x] > pois_before(x, c)) begin
          fail($sformatf("end word of context %0d reached the engine before its poison", x));
        end
        log($sformatf("end word of context %0d (%s may have sent it)", x, progs[best].name()));
        return;
      end
    end
    if (s0_exp.size() == 0) begin
      fail($sformatf(
           "stream-0 word (ctx %0d sect %0d word %0d last %0b) with no slot write",
           sw.ctx,
           sw.sect,
           sw.word,
           sw.last
           ));
      return;
    end
    e = s0_exp.pop_front();
    r = progs[e.prog];
    if (sw.ctx != r.sgl.xctl.ctx || sw.sect != r.dense[e.k] || sw.word != e.w || d !== e.data) begin
      fail($sformatf(
           "stream-0 word ctx %0d sect %0d word %0d: expected ctx %0d sect %0d %s %0d %s",
           sw.ctx,
           sw.sect,
           sw.word,
           r.sgl.xctl.ctx,
           r.dense[e.k],
           "word",
           e.w,
           $sformatf(
               "of %s with its slot data (lost, repeated or reordered word)", r.name()
           )
           ));
    end
    if (e.last != 2 && sw.last != e.last[0]) begin
      fail($sformatf(
           "stream-0 word %0d of sector %0d of %s: last %0b, expected %0b",
           e.w,
           e.k,
           r.name(),
           sw.last,
           e.last[0]
           ));
    end
    if (sw.last && r.stream_last) fail($sformatf("second last word of %s", r.name()));
    if (sw.last) r.stream_last = 1'b1;
    r.s0_taken[e.k]++;
    r.nstream++;
  endfunction

  function void enc_job(idn_enc_job_t j, longint unsigned c);
    xprog_prog_rec r;
    int k;
    if (!slot_owner.exists(j.slot) || !open_prog(slot_owner[j.slot])) begin
      fail($sformatf("encode job for slot %0d of no program in the DMA", j.slot));
      return;
    end
    r = progs[slot_owner[j.slot]];
    k = -1;
    foreach (r.slots[i]) if (r.slots[i] == j.slot) k = i;
    if (j.tag != r.f.tag || j.sect != r.dense[k] || j.t != r.f.t || j.atag != idn_make_atag(
            r.f.die, r.f.block, r.f.page, r.dense[k]
        )) begin
      fail($sformatf(
           "encode job of slot %0d (tag %0d sect %0d t %0d) does not match %s",
           j.slot,
           j.tag,
           j.sect,
           j.t,
           r.name()
           ));
    end
    if (r.enc_seen[k]) fail($sformatf("second encode job for sector %0d of %s", k, r.name()));
    for (int w = 0; w < DATA_WORDS; w++) begin
      if (!r.wr.exists(k * 256 + w)) begin
        fail($sformatf(
             "encode job for sector %0d of %s before its word %0d is written", k, r.name(), w));
        break;
      end
    end
    r.enc_seen[k] = 1'b1;
    r.enc_jobs++;
  endfunction

  function void enc_done(idn_enc_done_t d);
    if (slot_owner.exists(d.slot) && open_prog(slot_owner[d.slot])) begin
      progs[slot_owner[d.slot]].enc_dones++;
    end
  endfunction

  function void free(idn_free_req_t q, longint unsigned c);
    xprog_prog_rec r;
    if (!slot_owner.exists(q.slot) || !open_prog(slot_owner[q.slot])) begin
      fail($sformatf("free of slot %0d of no program in the DMA", q.slot));
      return;
    end
    r = progs[slot_owner[q.slot]];
    if (!q.prog) fail($sformatf("free of slot %0d of %s without prog", q.slot, r.name()));
    if (!r.in_error()) fail($sformatf("free of slot %0d of %s, not in error", q.slot, r.name()));
    if (r.freed.exists(q.slot)) fail($sformatf("slot %0d of %s freed twice", q.slot, r.name()));
    r.freed[q.slot] = 1'b1;
    r.frees++;
  endfunction

  function void prog_ready(idn_tag_t tag, bit err, longint unsigned c);
    xprog_prog_rec r;
    if (!tag_prog.exists(tag) || !open_prog(tag_prog[tag])) begin
      fail($sformatf("prog_ready for tag %0d with no program in the DMA", tag));
      return;
    end
    r = progs[tag_prog[tag]];
    if (r.pulse_ok + r.pulse_err != 0) fail($sformatf("second prog_ready for %s", r.name()));
    r.pulse_cycle = c;
    log($sformatf("prog_ready (error %0b) of %s", err, r.name()));
    if (err) begin
      r.pulse_err++;
      if (!r.in_error() && !(r.kind == K_PAR && poison_waiting(r))) begin
        fail($sformatf("prog_ready with error for %s, not in error", r.name()));
      end
      // A failed accumulate without its last word retires only after its poison.
      if (r.kind == K_ACC && !r.stream_last && !r.poisoned) begin
        bit last_pend = 1'b0;
        foreach (s0_exp[j]) if (s0_exp[j].prog == r.idx && s0_exp[j].last != 0) last_pend = 1;
        if (!last_pend) begin
          int x;
          x = r.sgl.xctl.ctx % NCTX;
          n_ret_need[x]++;
          r.poisoned = 1'b1;
          if (n_ret_need[x] > pois_before(x, c)) begin
            fail($sformatf("%s retires in error before it poisoned its context", r.name()));
          end
        end
      end
    end else begin
      r.pulse_ok++;
      if (r.in_error() && (r.mark_cycle() + SLACK < c)) begin
        fail($sformatf(
             "prog_ready without error for %s, in error since %0d", r.name(), r.mark_cycle()));
      end
      if (r.enc_dones != r.nsec) begin
        fail($sformatf(
             "prog_ready for %s after %0d of %0d encode done", r.name(), r.enc_dones, r.nsec));
      end
    end
  endfunction

  function void dma_ev(idn_dma_ev_t e, longint unsigned c);
    xprog_prog_rec r;
    if (e.ev == IDN_DEV_RELEASED) begin
      if (tag_prog.exists(e.tag) && open_prog(tag_prog[e.tag])) begin
        fail($sformatf("RELEASED for tag %0d while its program is in the DMA", e.tag));
      end
      return;
    end
    if (!tag_prog.exists(e.tag) || !open_prog(tag_prog[e.tag])) begin
      fail($sformatf("event %0d for tag %0d with no program in the DMA", e.ev, e.tag));
      return;
    end
    r = progs[tag_prog[e.tag]];
    log($sformatf("event %0d of %s", e.ev, r.name()));
    if (r.ev_ready + r.ev_drained != 0) fail($sformatf("event after the last of %s", r.name()));
    case (e.ev)
      IDN_DEV_PROG_READY: r.ev_ready++;
      IDN_DEV_AXI_ERR: r.ev_axierr++;
      IDN_DEV_XOR_POISON: begin
        r.ev_xpoison++;
        claim_poison(r);
      end
      IDN_DEV_DRAINED: r.ev_drained++;
      default: fail($sformatf("event %0d for %s", e.ev, r.name()));
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Context read selector
  // ---------------------------------------------------------------------------------------
  int unsigned rs_out0;  // context reads outstanding at the start of the cycle

  function void rs_step(longint unsigned c);
    logic [1:0] hs;
    hs = vif.rs_valid & vif.rs_ready;
    for (int q = 0; q < 2; q++) begin
      if (rs_held[q] && !vif.rs_valid[q]) fail($sformatf("context read %0d withdrawn", q));
      if (rs_held[q] && vif.rs_valid[q] && vif.rs_ctx[q] != rs_held_ctx[q]) begin
        fail($sformatf("context read %0d changed while held", q));
      end
      // A new context read of the fill only once the previous fill has ended.
      if (q == 1 && vif.rs_valid[1] && !rs_held[1] && req_q[1].size() != 0) begin
        fail("the fill presents a context read before its previous read-out ended");
      end
    end
    if (vif.rs_ready[0] && vif.rs_ready[1]) fail("both context read requesters granted");
    // The selector presents a request while a requester waits and fewer than RDSEL_DEPTH
    // reads are outstanding at the cycle's start (its owner FIFO has room), and never else.
    if (vif.fe_valid != ((vif.rs_valid != 2'b00) && (rs_out0 < RDSEL_DEPTH))) begin
      fail("the selector's request valid does not follow its requesters and its room");
    end
    if (vif.fe_valid && vif.fe_ready && (hs == 2'b00)) begin
      fail("context read taken from no requester");
    end
    if (hs != 2'b00 && !(vif.fe_valid && vif.fe_ready)) fail("requester granted without a take");
    if (vif.rs_valid == 2'b11) n_both_wait++;
    for (int q = 0; q < 2; q++) begin
      if (hs[q]) begin
        xprog_sweep s;
        bit pz;
        if (vif.fe_ctx != vif.rs_ctx[q]) fail($sformatf("context read %0d: context changed", q));
        pz = ctx_poison[vif.fe_ctx%NCTX];
        s  = new(sweeps.size(), q, vif.fe_ctx, pz, c);
        sweeps.push_back(s);
        sweep_q.push_back(s.id);
        req_q[q].push_back(s.id);
        n_sweeps[q]++;
        if (pz) n_sweep_poison++;
        // A fill's read-out is claimed by its parity program later: by the first slot word
        // (each read-out has its own image) or by the program's XOR_POISON (a poisoned one).
        // A parity program in error may read its context or not.
        if (q == 1 && par_q.size() == 0) begin
          fail("the fill sends a context read with no parity program in the DMA");
        end
        if (sweep_q.size() > max_q) max_q = sweep_q.size();
        if (sweep_q.size() > RDSEL_DEPTH) begin
          fail(
              $sformatf(
              "%0d context reads outstanding, above the selector's %0d", sweep_q.size(), RDSEL_DEPTH
              ));
        end
        log($sformatf(
            "context read %0d taken from requester %0d (ctx %0d, poison %0b)", s.id, q, s.ctx, pz));
        rs_wait[q] = 0;
      end else if (vif.rs_valid[q] && hs != 2'b00) begin
        rs_wait[q]++;
        if (rs_wait[q] > max_rs_wait) max_rs_wait = rs_wait[q];
        if (rs_wait[q] > 1) begin
          fail($sformatf(
               "context read requester %0d passed over %0d times while waiting", q, rs_wait[q]));
        end
      end else if (!vif.rs_valid[q]) begin
        rs_wait[q] = 0;
      end
      rs_held[q]     = vif.rs_valid[q] && !vif.rs_ready[q];
      rs_held_ctx[q] = vif.rs_ctx[q];
    end
  endfunction

  function void ro_step(longint unsigned c);
    xprog_sweep s;
    int q;
    if (!vif.ro_valid) begin
      if (vif.ro_valid_r != 2'b00) fail("read-out beat routed with no beat");
      return;
    end
    if (sweep_q.size() == 0) begin
      fail("bench: read-out beat with no read taken");
      return;
    end
    s = sweeps[sweep_q[0]];
    q = s.req;
    if (vif.ro_valid_r != (2'b01 << q)) begin
      fail($sformatf(
           "read-out beat of read %0d (requester %0d) routed to %b", s.id, q, vif.ro_valid_r));
    end
    if (vif.ro_ready != vif.ro_ready_r[q]) begin
      fail($sformatf("selector's beat ready is not requester %0d's", q));
    end
    if (!(vif.ro_ready)) return;
    s.sent++;
    s.got++;
    if (vif.ro.last) s.end_cycle = c;
    if (vif.ro.last) begin
      if (s.got != s.beats()) fail($sformatf("read-out %0d ended after %0d beats", s.id, s.got));
      s.done = 1'b1;
      void'(sweep_q.pop_front());
      void'(req_q[q].pop_front());
    end
  endfunction

  // A poisoned read-out of the fill that the parity program may claim by its XOR_POISON.
  function bit poison_waiting(xprog_prog_rec r);
    foreach (sweeps[i]) begin
      if (sweeps[i].req == 1 && sweeps[i].poison && sweeps[i].prog < 0 && sweeps[i].done &&
          !sweeps[i].dropped && sweeps[i].ctx == r.sgl.xctl.ctx &&
          sweeps[i].take_cycle >= r.acc_cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // XOR_POISON of a parity program: the oldest poisoned read-out of the fill of its context,
  // taken after its fetch, finished, and claimed by no other program.
  function void claim_poison(xprog_prog_rec r);
    if (r.kind != K_PAR) begin
      fail($sformatf("XOR_POISON for %s", r.name()));
      return;
    end
    foreach (sweeps[i]) begin
      if (sweeps[i].req == 1 && sweeps[i].poison && sweeps[i].prog < 0 && sweeps[i].done &&
          !sweeps[i].dropped && sweeps[i].ctx == r.sgl.xctl.ctx &&
          sweeps[i].take_cycle >= r.acc_cycle) begin
        sweeps[i].prog = r.idx;
        r.sweep        = i;
        if (!r.xp) begin
          r.xp       = 1'b1;
          r.xp_cycle = sweeps[i].end_cycle;
        end
        return;
      end
    end
    fail($sformatf("XOR_POISON for %s without a poisoned read-out of its context", r.name()));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Outcome of a program
  // ---------------------------------------------------------------------------------------
  function void try_close(xprog_prog_rec r, longint unsigned c);
    if (r.pulse_ok + r.pulse_err == 0) return;
    if (r.ev_ready + r.ev_drained == 0) return;
    if (r.pulse_err != 0) begin
      if (r.frees < r.nsec) return;
      if (r.kind == K_ACC && !r.stream_last) begin
        // It ends once an end word of its context is there for it.
        int x;
        x = r.sgl.xctl.ctx % NCTX;
        if (n_endw[x] <= n_closed_need[x]) return;
        n_closed_need[x]++;
        r.end_word = 1'b1;
      end
    end else if (r.kind == K_ACC && !r.stream_last) begin
      return;
    end
    r.closed = 1'b1;
    check_outcome(r);
  endfunction

  function void check_outcome(xprog_prog_rec r);
    string n;
    n = $sformatf(
        "%s%s%s%s",
        r.name(),
        r.aborted ? $sformatf(
            " aborted at %0d", r.abort_cycle
        ) : "",
        r.err_axi ? $sformatf(
            " error beat at %0d", r.err_cycle
        ) : "",
        r.xp ? $sformatf(
            " poisoned read-out at %0d", r.xp_cycle
        ) : ""
    );
    if (r.pulse_ok != 0) begin
      n_ok++;
      if (r.ev_ready != 1 || r.ev_drained != 0 || r.ev_axierr != 0 || r.ev_xpoison != 0) begin
        fail($sformatf(
             "%s ready without error but events %0d/%0d/%0d/%0d",
             n,
             r.ev_ready,
             r.ev_axierr,
             r.ev_xpoison,
             r.ev_drained
             ));
      end
      if (r.nwr != r.total_words())
        fail($sformatf("%s ready with %0d of %0d words", n, r.nwr, r.total_words()));
      if (r.enc_jobs != r.nsec) fail($sformatf("%s ready with %0d encode jobs", n, r.enc_jobs));
      if (r.frees != 0) fail($sformatf("%s ready but %0d slots freed", n, r.frees));
      if (r.kind == K_ACC && r.nstream != r.total_words()) begin
        fail($sformatf("%s ready with %0d of %0d stream words", n, r.nstream, r.total_words()));
      end
      if (r.kind == K_PAR && (r.sweep < 0 || r.xp)) fail($sformatf("%s ready unfilled", n));
    end else begin
      n_err++;
      if (r.ev_drained != 1 || r.ev_ready != 0) fail($sformatf("%s in error without DRAINED", n));
      // AXI_ERR for an error beat written before the program was aborted (an abort marks
      // it in error without that event; within SLACK of each other either).
      begin
        bit exp_e, either;
        exp_e = r.err_axi && (!r.aborted || (r.err_cycle <= r.abort_cycle));
        either = r.err_axi && r.aborted && (r.err_cycle <= r.abort_cycle + SLACK) &&
            (r.abort_cycle <= r.err_cycle + SLACK);
        if (r.ev_axierr > 1 || (!either && (r.ev_axierr != (exp_e ? 1 : 0)))) begin
          fail($sformatf("%s: %0d AXI_ERR events, error beat %0b", n, r.ev_axierr, r.err_axi));
        end
      end
      if (r.ev_xpoison > 1 || (r.kind == K_PAR && !r.aborted && r.ev_xpoison == 0)) begin
        // A parity program has no other cause of error than an abort or its poisoned
        // context.
        fail($sformatf("%s: %0d XOR_POISON events", n, r.ev_xpoison));
      end
      if (r.frees != r.nsec) fail($sformatf("%s freed %0d of %0d slots", n, r.frees, r.nsec));
      if (r.kind == K_PAR && r.xp && (r.nwr != 0 || r.enc_jobs != 0)) begin
        fail($sformatf("%s with a poisoned context moved data (%0d words)", n, r.nwr));
      end
      if (r.kind == K_PAR && r.xp && r.ev_xpoison != 0 && r.aborted &&
          (r.abort_cycle + SLACK < r.xp_cycle)) begin
        fail($sformatf("%s: XOR_POISON after its abort", n));
      end
      if (r.kind == K_ACC && !r.stream_last && !r.poisoned) begin
        fail($sformatf("failed %s without poison", n));
      end
      // Its last word reached the engine before the error: a poison may follow (an
      // accumulate that ends in error poisons its context whatever the phase), or not.
      if (r.kind == K_ACC && r.stream_last) opt_poison[r.sgl.xctl.ctx%NCTX]++;
    end
    log($sformatf("closed %s: %s", n, r.pulse_ok ? "ready" : "in error"));
  endfunction

  function int pending();
    int n = 0;
    foreach (progs[i]) if (!progs[i].closed) n++;
    return n;
  endfunction

  function void report_pending();
    foreach (progs[i]) begin
      xprog_prog_rec r;
      r = progs[i];
      if (r.closed) continue;
      $display("  pending %s: accepted %0b, %0d of %0d words, %0d stream words, %0d jobs %s",
               r.name(), r.accepted, r.nwr, r.total_words(), r.nstream, r.enc_jobs,
               $sformatf("%0d done, pulses %0d/%0d, events %0d/%0d/%0d/%0d, frees %0d%s",
                         r.enc_dones, r.pulse_ok, r.pulse_err, r.ev_ready, r.ev_axierr,
                         r.ev_xpoison, r.ev_drained, r.frees, r.in_error() ? ", in error" : ""));
    end
    $display("  stream words expected %0d, read-outs outstanding %0d", s0_exp.size(),
             sweep_q.size());
  endfunction

  function void final_checks();
    if (s0_exp.size() != 0)
      fail($sformatf("%0d stream-0 words never reached the engine", s0_exp.size()));
    if (sweep_q.size() != 0) fail($sformatf("%0d read-outs not finished", sweep_q.size()));
    foreach (progs[i]) if (!progs[i].closed) fail($sformatf("%s not ended", progs[i].name()));
    // Every read-out of the fill is claimed by a parity program, but for those of parity
    // programs that ended in error without claiming one (their read-out dropped).
    begin
      int unclaimed = 0, may = 0;
      foreach (sweeps[i])
      if (sweeps[i].req == 1 && !sweeps[i].dropped && sweeps[i].prog < 0) unclaimed++;
      foreach (progs[i])
      if (progs[i].kind == K_PAR && progs[i].pulse_err != 0 && progs[i].sweep < 0) may++;
      if (unclaimed > may) begin
        fail($sformatf(
             "%0d read-outs of the fill claimed by no parity program (%0d %s)",
             unclaimed,
             may,
             "failed parity programs without one"
             ));
      end
    end
    foreach (n_pois[i]) begin
      if (n_endw[i] != n_closed_need[i]) begin
        fail($sformatf(
             "%0d end words of context %0d for %0d failed accumulates",
             n_endw[i],
             i,
             n_closed_need[i]
             ));
      end
      if (n_pois[i] < n_closed_need[i] || n_pois[i] > n_closed_need[i] + opt_poison[i]) begin
        fail($sformatf(
             "%0d poisons of context %0d for %0d failed accumulates (%0d may)",
             n_pois[i],
             i,
             n_closed_need[i],
             opt_poison[i]
             ));
      end
    end
  endfunction
endclass

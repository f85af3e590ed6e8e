// dma_sb: scoreboard of the DMA bench.
// Function: holds the host memory, the scatter lists by tag, the owner of every host unit
//   and buffer slot, the next-slot table and the program and delivery records. The port
//   models report every handshake here; each report is checked against the specification
//   (DMA chapter; interface chapter: memory clients, buffer client port, slot chains,
//   buffer/codec/delivery) and failures name the cycle, tag, slot and the clause.
class dma_sb;
  virtual idn_dma_if vif;
  string name;
  int errors;
  string first_err;
  dma_host_mem hm;
  idn_sgl_t sgl_tab[int];
  owner_t umap[longint unsigned];
  owner_t slot_own[int];
  int nxt_tab[int];
  dma_prog_rec progs[$];
  dma_dlv_rec dlvs[$];
  int act_prog[int];  // tag -> program record, presented and open
  int dlv_tag_list[int][$];  // tag -> delivery records
  int freed_slots[$];  // slots the DMA freed, for the test's pool
  bit dlv_errseen[int];
  bit dlv_abort_first[int];
  int dlv_axierr[int];
  int dlv_drained[int];
  // Stop state of a tag (DMA chapter, Stop state and release): cycle of the abort or first
  // write error that stopped it; releases accepted and not yet answered; tags released.
  longint unsigned tag_stop[int];
  longint unsigned rel_pend[int];
  bit need_rel[int];
  longint unsigned accept_cyc;  // cycle of the last command acceptance
  int released_q[$];
  int chain_busy;
  // presented, not yet accepted memory requests (set by the AXI models every cycle)
  bit rd_pres_on;
  longint unsigned rd_pres_addr;
  bit wr_pres_on;
  longint unsigned wr_pres_addr;
  // throughput figures
  longint unsigned prog_beats;
  longint unsigned first_prog_beat;
  longint unsigned last_prog_beat;
  longint unsigned dlv_bytes;
  longint unsigned first_dlv_acc;
  longint unsigned last_dlv_ev;
  int n_enc;
  int n_reenc_jobs;  // encode jobs of re-encode fetches
  int n_rd_req;  // AXI read requests accepted
  int n_free;
  int sgl_count[int];  // lookups per tag
  // Free port in the previous cycle: a free presented; a delivery's free taken
  bit fp_prev_v;
  bit fp_prev_dlv_take;
  bit trace;  // +trace: print every handshake reported
  int fault;  // +fault=N: a model corrupts its answers (checks the checks)

  function new(virtual idn_dma_if vif, string name);
    this.vif  = vif;
    this.name = name;
    trace     = $test$plusargs("trace");
    if (!$value$plusargs("fault=%d", fault)) fault = 0;
    hm = new();
    clear();
  endfunction

  function void clear();
    hm.clear();
    sgl_tab.delete();
    umap.delete();
    slot_own.delete();
    nxt_tab.delete();
    progs.delete();
    dlvs.delete();
    act_prog.delete();
    dlv_tag_list.delete();
    freed_slots.delete();
    dlv_errseen.delete();
    dlv_abort_first.delete();
    dlv_axierr.delete();
    dlv_drained.delete();
    tag_stop.delete();
    rel_pend.delete();
    need_rel.delete();
    released_q.delete();
    sgl_count.delete();
    chain_busy       = -1;
    rd_pres_on       = 1'b0;
    wr_pres_on       = 1'b0;
    prog_beats       = 0;
    first_prog_beat  = 0;
    last_prog_beat   = 0;
    dlv_bytes        = 0;
    first_dlv_acc    = 0;
    last_dlv_ev      = 0;
    n_enc            = 0;
    n_free           = 0;
    fp_prev_v        = 1'b0;
    fp_prev_dlv_take = 1'b0;
    n_reenc_jobs     = 0;
    n_rd_req         = 0;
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

  // Host address of byte off of a command's buffer (segments up to the first zero length).
  function longint unsigned sgl_addr(idn_sgl_t s, longint unsigned off, output bit ok);
    ok = 1'b0;
    for (int j = 0; j < IDN_SEGS; j++) begin
      longint unsigned len;
      len = longint'(s.seg[j].len) * UNIT;
      if (len == 0) return 0;
      if (off < len) begin
        ok = 1'b1;
        return (longint'(s.seg[j].addr) << 6) + off;
      end
      off -= len;
    end
    return 0;
  endfunction

  function void map_units(own_e kind, int idx, int k, idn_sgl_t s, int unsigned stride);
    for (int u = 0; u < stride / UNIT; u++) begin
      bit ok;
      longint unsigned a;
      a = sgl_addr(s, longint'(k) * stride + u * UNIT, ok);
      if (!ok) fail("bench: scatter list shorter than the sectors");
      if (umap.exists(a / UNIT)) fail($sformatf("bench: host unit %h owned twice", a));
      umap[a/UNIT] = '{kind, idx, k, u};
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Records made by the test
  // ---------------------------------------------------------------------------------------
  function int add_prog(idn_prog_fetch_t f, idn_sgl_t s, int slots[$]);
    dma_prog_rec r;
    r = new(progs.size(), f, s, slots);
    progs.push_back(r);
    // A re-encode fetch has no scatter list and owns no host byte: any AXI read or
    // scatter-list lookup for it fails.
    if (!f.reenc) sgl_tab[f.tag] = s;
    for (int k = 0; k < r.nsec; k++) begin
      if (slot_own.exists(slots[k])) fail($sformatf("bench: slot %0d reserved twice", slots[k]));
      slot_own[slots[k]] = '{OWN_PROG, r.idx, k, 0};
      if (k + 1 < r.nsec) nxt_tab[slots[k]] = slots[k+1];
      else nxt_tab[slots[k]] = $urandom_range(CFG.BUF_SECTORS - 1);  // never written
      if (!f.reenc) map_units(OWN_PROG, r.idx, k, s, r.stride);
    end
    return r.idx;
  endfunction

  function int add_dlv(idn_deliver_t d, idn_sgl_t s, buf_word_t img[$]);
    dma_dlv_rec r;
    r     = new(dlvs.size(), d, s);
    r.img = img;
    dlvs.push_back(r);
    dlv_tag_list[d.tag].push_back(r.idx);
    sgl_tab[d.tag] = s;
    if (slot_own.exists(d.slot)) fail($sformatf("bench: slot %0d reserved twice", d.slot));
    slot_own[d.slot] = '{OWN_DLV, r.idx, r.k, 0};
    // An accumulate-only delivery owns no host bytes: any write of it fails.
    if (!r.xonly) map_units(OWN_DLV, r.idx, r.k, s, r.stride);
    return r.idx;
  endfunction

  function void prog_present(int idx);
    progs[idx].presented = 1'b1;
    act_prog[progs[idx].f.tag] = idx;
  endfunction

  function void prog_accept(int idx, longint unsigned cyc);
    log($sformatf("fetch accepted: %s, %0d sectors", progs[idx].name(), progs[idx].nsec));
    progs[idx].accepted  = 1'b1;
    progs[idx].acc_cycle = cyc;
    // A re-encode fetch's sectors are landed at once (copyback chapter, DMA).
    if (progs[idx].f.reenc) foreach (progs[idx].last_wr[k]) progs[idx].last_wr[k] = cyc;
    // A fetch of a stopped tag (aborted while the program waited for its slots) must fetch
    // nothing and end in error; within SLACK of the stop either way.
    if (tag_stop.exists(progs[idx].f.tag) && !progs[idx].aborted) begin
      progs[idx].aborted = 1'b1;
      progs[idx].abort_cycle = (tag_stop[progs[idx].f.tag] + SLACK < cyc) ? cyc - SLACK - 1 : cyc;
    end
  endfunction

  // The acceptance of a new command of a tag: a stop of the tag before it (an abort of the
  // idle tag) ends with no answer; an abort in the same cycle applies to the new command.
  function void accept(idn_tag_t tag, longint unsigned cyc);
    log($sformatf("command accepted: tag %0d", tag));
    accept_cyc = cyc;
    if (tag_stop.exists(tag) && (tag_stop[tag] < cyc)) begin
      tag_stop.delete(tag);
      need_rel.delete(tag);
    end
  endfunction

  // A release of a tag: the tag's stop state ends (an abort in the same cycle keeps it).
  function void rel_accept(idn_tag_t tag, longint unsigned cyc);
    log($sformatf("release accepted: tag %0d", tag));
    if (rel_pend.exists(tag)) fail($sformatf("bench: second release of tag %0d", tag));
    rel_pend[tag] = cyc;
    if (tag_stop.exists(tag) && (tag_stop[tag] < cyc)) tag_stop.delete(tag);
  endfunction

  // RELEASED: after a release, once every delivery of the tag accepted before it has all
  // its responses and its outcome (DMA chapter, Stop state and release).
  function void rel_done(idn_tag_t tag, longint unsigned cyc);
    if (!rel_pend.exists(tag)) begin
      fail($sformatf("RELEASED for tag %0d without a release", tag));
      return;
    end
    foreach (dlvs[i]) begin
      dma_dlv_rec c;
      c = dlvs[i];
      if ((c.d.tag != tag) || !c.accepted || (c.acc_cycle > rel_pend[tag])) continue;
      if ((c.wr_out != 0) || !(c.delivered || c.marked || c.err_resp)) begin
        fail($sformatf(
             "RELEASED for tag %0d while %s has %0d responses outstanding %s",
             tag,
             c.name(),
             c.wr_out,
             "(DMA chapter, Stop state and release)"
             ));
      end
    end
    if (act_prog.exists(tag) && progs[act_prog[tag]].accepted && !progs[act_prog[tag]].closed) begin
      fail($sformatf("RELEASED for tag %0d while %s is open", tag, progs[act_prog[tag]].name()));
    end
    rel_pend.delete(tag);
    released_q.push_back(tag);
  endfunction

  // XOR stream 1 (XOR engine chapter, Integration; DMA chapter): the words of each
  // accumulating delivery, in acceptance order, word 0 to the last, context, sector and word
  // index of the delivery, the slot's words (all ones when erased), last on the final word
  // of the accumulate's final sector. A delivery that may be in error (an error or abort of
  // its tag) may stream only a prefix of its words (the pieces issued before the error).
  // Every accumulating delivery that retires without DELIVERED poisons its context, with
  // cancel when it is the final sector and its last word was not streamed.
  int xq[$];  // accumulating deliveries in acceptance order
  int unsigned n_xwords;
  int unsigned n_xlast;
  idn_xor_poison_t xpoisons[$];

  function buf_word_t x_exp(dma_dlv_rec r, int unsigned w);
    return r.d.erased ? '1 : r.img[w];
  endfunction

  function void x_word(idn_xor_sw_t sw, buf_word_t data);
    dma_dlv_rec r;
    buf_word_t  e;
    // Deliveries stream in acceptance order (the issuer's order). Deliveries in error may
    // stream a prefix of their words, possibly none: the word belongs to the first delivery
    // that expects it (context, sector, word index and data), and the deliveries in error
    // before that one have ended their streams. A delivery not in error is never skipped.
    begin
      int j;
      j = 0;
      while ((j < xq.size() - 1) && dlvs[xq[j]].marked &&
             !((sw.sect == dlvs[xq[j]].d.sect) && (32'(sw.word) == dlvs[xq[j]].nxw) &&
               (32'(sw.ctx) == dlvs[xq[j]].sgl.xctl.ctx) &&
               (data == x_exp(
          dlvs[xq[j]], dlvs[xq[j]].nxw
      )))) begin
        j++;
      end
      repeat (j) void'(xq.pop_front());
    end
    if (xq.size() == 0) begin
      fail("XOR stream word without an accumulating delivery");
      return;
    end
    r = dlvs[xq[0]];
    e = r.d.erased ? '1 : r.img[r.nxw];
    if ((32'(sw.ctx) != r.sgl.xctl.ctx) || (sw.sect != r.d.sect) || (32'(sw.word) != r.nxw) ||
        (data != e) || (sw.last != (r.d.xlast && (r.nxw == DATA_WORDS - 1)))) begin
      fail($sformatf(
           "XOR stream word %0d of %s: ctx %0d sect %0d word %0d last %0d%s",
           r.nxw,
           r.name(),
           sw.ctx,
           sw.sect,
           sw.word,
           sw.last,
           (data != e) ? ", data differs" : ""
           ));
      // The accumulating deliveries still expected, for the diagnosis.
      foreach (xq[i]) begin
        $display("  XOR stream queue %0d: %s marked %0d words %0d, word matches %0d", i,
                 dlvs[xq[i]].name(), dlvs[xq[i]].marked, dlvs[xq[i]].nxw, data == x_exp(
                 dlvs[xq[i]], sw.word));
      end
    end
    n_xwords++;
    if (sw.last) n_xlast++;
    r.nxw++;
    if (r.nxw == DATA_WORDS) void'(xq.pop_front());
  endfunction

  function void x_poison(idn_xor_poison_t p);
    xpoisons.push_back(p);
  endfunction

  // End check of the poisons: the multiset expected from the deliveries' outcomes.
  function void x_final();
    int exp_n[int];
    int got_n[int];
    foreach (xq[i]) begin
      if (!dlvs[xq[i]].marked) fail($sformatf("%s not streamed", dlvs[xq[i]].name()));
    end
    foreach (dlvs[i]) begin
      dma_dlv_rec d;
      int k;
      d = dlvs[i];
      if (!d.xacc || !d.accepted || d.delivered) continue;
      k = 2 * int'(d.sgl.xctl.ctx) + int'(d.d.xlast && (d.nxw < DATA_WORDS));
      exp_n[k] = exp_n.exists(k) ? exp_n[k] + 1 : 1;
    end
    foreach (xpoisons[i]) begin
      int k;
      k = 2 * int'(xpoisons[i].ctx) + int'(xpoisons[i].cancel);
      got_n[k] = got_n.exists(k) ? got_n[k] + 1 : 1;
    end
    for (int k = 0; k < 8; k++) begin
      int a;
      int b;
      a = exp_n.exists(k) ? exp_n[k] : 0;
      b = got_n.exists(k) ? got_n[k] : 0;
      if (a != b) begin
        fail($sformatf(
             "XOR poisons of context %0d with cancel %0d: %0d, expected %0d", k / 2, k % 2, b, a));
      end
    end
  endfunction

  function void dlv_accept(int idx, longint unsigned cyc);
    dma_dlv_rec r;
    r = dlvs[idx];
    if (r.xacc) xq.push_back(idx);
    log($sformatf("delivery accepted: %s, ordinal %0d", r.name(), r.k));
    r.accepted  = 1'b1;
    r.acc_cycle = cyc;
    if (first_dlv_acc == 0) first_dlv_acc = cyc;
    // DMA chapter, Stop state and release: a delivery accepted while its tag is stopped
    // starts in error (within SLACK of the stop, either way).
    if (tag_stop.exists(r.d.tag)) begin
      r.marked     = 1'b1;
      r.mark_cycle = cyc;
      if (tag_stop[r.d.tag] + SLACK < cyc) r.must_fail = 1'b1;
    end
    // DMA chapter, Read delivery, Errors and abort: a delivery accepted while a busy entry
    // of its tag is in error inherits the error. An entry with responses outstanding is
    // certainly busy; one without may already have retired, its free still in the output
    // register, so the new delivery may then go either way.
    foreach (dlv_tag_list[r.d.tag][i]) begin
      dma_dlv_rec o;
      o = dlvs[dlv_tag_list[r.d.tag][i]];
      if ((o.idx != idx) && o.busy() && o.marked && !o.drain_acc) begin
        if (!r.marked) begin
          r.marked     = 1'b1;
          r.mark_cycle = cyc;
        end
        if ((o.err_resp || o.mark_evt || o.must_fail) && (o.wr_out > 0) &&
            (o.mark_cycle + SLACK < cyc)) begin
          r.must_fail = 1'b1;
        end
      end
    end
  endfunction

  // The test frees the chain of a program that became ready (the channel's role).
  function void channel_free(int idx);
    dma_prog_rec r;
    r = progs[idx];
    foreach (r.slots[k]) begin
      if (slot_own.exists(r.slots[k])) slot_own.delete(r.slots[k]);
      freed_slots.push_back(r.slots[k]);
    end
    r.chan_freed = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reports of the port models
  // ---------------------------------------------------------------------------------------
  function idn_sgl_t sgl_req(idn_tag_t tag);
    bit live;
    if (!sgl_count.exists(tag)) sgl_count[tag] = 0;
    sgl_count[tag]++;
    log($sformatf(
        "scatter-list lookup tag %0d: mask %08h",
        tag,
        sgl_tab.exists(
            tag
        ) ? sgl_tab[tag].sect_mask : 0
        ));
    live = act_prog.exists(tag) && progs[act_prog[tag]].accepted;
    if (live && progs[act_prog[tag]].f.reenc) begin
      fail($sformatf(
           "scatter-list lookup of tag %0d for %s %s",
           tag,
           progs[act_prog[tag]].name(),
           "(copyback chapter, DMA: a re-encode looks up no scatter list)"
           ));
    end
    if (dlv_tag_list.exists(tag)) begin
      foreach (dlv_tag_list[tag][i]) if (dlvs[dlv_tag_list[tag][i]].busy()) live = 1'b1;
    end
    if (!live) begin
      fail($sformatf(
           "scatter-list lookup of tag %0d with no program or delivery of the tag %s",
           tag,
           "in the DMA (DMA chapter, Scatter-list position)"
           ));
    end
    if (sgl_tab.exists(tag)) return sgl_tab[tag];
    return '0;
  endfunction

  function owner_t owner_of(longint unsigned a);
    owner_t o;
    o.kind = OWN_NONE;
    if (umap.exists(a / UNIT)) o = umap[a/UNIT];
    return o;
  endfunction

  function bit req_shape_ok(mem_req_t q, string what);
    if ((q.beats == 0) || (q.beats > MAX_BEATS)) begin
      fail($sformatf(
           "%s request of %0d beats at %h: length outside 1..%0d %s",
           what,
           q.beats,
           q.addr,
           MAX_BEATS,
           "(interface chapter, Memory clients of the AXI master)"
           ));
      return 1'b0;
    end
    if ((q.addr % WB) != 0) begin
      fail($sformatf(
           "%s request address %h not aligned to the bus %s",
           what,
           q.addr,
           "(interface chapter, Memory clients of the AXI master)"
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Read request accepted by the AXI model. Returns the program record, or -1.
  function int rd_req(mem_req_t q, longint unsigned pres_cycle);
    owner_t o0;
    dma_prog_rec r;
    log($sformatf("read request %h %0d beats ctx %h", q.addr, q.beats, q.ctx));
    n_rd_req++;
    if (!req_shape_ok(q, "read")) return -1;
    o0 = owner_of(q.addr);
    for (int i = 0; i < q.beats; i++) begin
      longint unsigned a;
      owner_t o;
      a = q.addr + i * WB;
      o = owner_of(a);
      if ((o.kind != OWN_PROG) || (o.idx != o0.idx) || (o.k != o0.k) ||
          (o.uoff * UNIT + a % UNIT != o0.uoff * UNIT + q.addr % UNIT + i * WB)) begin
        fail($sformatf(
             "read request %h, %0d beats: beat %0d at %h is not in the host %s",
             q.addr,
             q.beats,
             i,
             a,
             "range of the same program sector (DMA chapter, Scatter-list position)"
             ));
        return -1;
      end
    end
    r = progs[o0.idx];
    if (!r.accepted || r.closed) begin
      fail($sformatf("read request %h for %s, which is not in the DMA", q.addr, r.name()));
      return -1;
    end
    if (r.in_error() && (pres_cycle > r.mark_cycle() + SLACK)) begin
      fail($sformatf(
           "read request %h (ordinal %0d, slot %0d) presented at cycle %0d for %s %s%0d %s",
           q.addr,
           o0.k,
           r.slots[o0.k],
           pres_cycle,
           r.name(),
           "in error since cycle ",
           r.mark_cycle(),
           "(DMA chapter, Program fetch, Errors and abort: no further piece)"
           ));
    end
    r.rd_out += q.beats;
    return r.idx;
  endfunction

  // A read beat returned. One with err marks its program in error only when it is written
  // into its slot: the DMA's landing path takes a beat through a register and a FIFO into
  // the buffer write port (DMA chapter, Program fetch, Data: two cycles from beat to buffer
  // write, longer while the buffer write port waits), and the beat's error takes effect with
  // that write. Until then the issuer may still present pieces and sectors may still land
  // and get their encode jobs. The beat's slot word is recorded here and the mark is set by
  // buf_write.
  function void rd_beat(int idx, bit err, longint unsigned cyc, longint unsigned a);
    dma_prog_rec r;
    r = progs[idx];
    r.rd_out--;
    prog_beats++;
    if (first_prog_beat == 0) first_prog_beat = cyc;
    last_prog_beat = cyc;
    if (err) begin
      owner_t o;
      log($sformatf("read beat %h with err", a));
      o = owner_of(a);
      if ((o.kind == OWN_PROG) && (o.idx == idx)) begin
        r.err_words[o.k*128+(o.uoff*UNIT+a%UNIT)/WB] = 1'b1;
      end
    end
  endfunction

  function buf_word_t exp_prog_word(dma_prog_rec r, int k, int w);
    buf_word_t x;
    for (int b = 0; b < WB; b++) begin
      int unsigned o;
      bit ok;
      o = w * WB + b;
      if (o >= r.mbytes) x[b*8+:8] = 8'h00;
      else x[b*8+:8] = hm.rd(sgl_addr(r.sgl, longint'(k) * r.stride + o, ok));
    end
    return x;
  endfunction

  function void update_done(dma_prog_rec r, longint unsigned cyc);
    bit all;
    if (r.all_done) return;
    all = 1'b1;
    for (int k = 0; k < r.nsec; k++) begin
      if (r.f.raw ? (r.words[k] != r.mwords) : !r.enc_done[k]) all = 1'b0;
    end
    if (all) begin
      r.all_done   = 1'b1;
      r.done_cycle = cyc;
    end
  endfunction

  function void buf_write(buf_req_t q, longint unsigned cyc);
    owner_t o;
    dma_prog_rec r;
    int k;
    int key;
    if (!q.we)
      fail($sformatf("buffer write port request without we (slot %0d word %0d)", q.slot, q.word));
    if (!slot_own.exists(q.slot) || (slot_own[q.slot].kind != OWN_PROG)) begin
      fail($sformatf(
           "buffer write to slot %0d word %0d, which no program in the DMA holds %s",
           q.slot,
           q.word,
           "(buffer reservation and slot chains; DMA chapter, Program fetch)"
           ));
      return;
    end
    o = slot_own[q.slot];
    r = progs[o.idx];
    k = o.k;
    if (r.f.reenc) begin
      fail($sformatf(
           "buffer write to slot %0d word %0d of %s %s",
           q.slot,
           q.word,
           r.name(),
           "(copyback chapter, DMA: the slots hold the corrected data; the lane writes the spare)"
           ));
      return;
    end
    if (!r.accepted || (r.pulse_ok != 0)) begin
      fail($sformatf(
           "buffer write to slot %0d word %0d of %s %s",
           q.slot,
           q.word,
           r.name(),
           "outside its fetch (before the fetch or after prog_ready)"
           ));
      return;
    end
    if (q.word >= SLOT_WORDS) begin
      fail($sformatf(
           "buffer write to word %0d of slot %0d (ordinal %0d) of %s: a slot has %0d %s",
           q.word,
           q.slot,
           k,
           r.name(),
           SLOT_WORDS,
           "words (buffer client port)"
           ));
      return;
    end
    if (q.word >= r.mwords) begin
      if (r.f.raw && (q.wdata == '0)) return;
      fail($sformatf(
           "buffer write to word %0d of slot %0d (ordinal %0d) of %s: beyond the %0d %s",
           q.word,
           q.slot,
           k,
           r.name(),
           r.mwords,
           "words of the sector's data (DMA chapter, Program fetch, Data)"
           ));
      return;
    end
    key = k * 128 + q.word;
    // The error beat's write: from here the program is in error (rd_beat).
    if (r.err_words.exists(key) && !r.err_axi) begin
      r.err_axi   = 1'b1;
      r.err_cycle = cyc;
      log($sformatf("error beat of %s written to slot %0d word %0d", r.name(), q.slot, q.word));
    end
    if (r.wmask.exists(key)) begin
      fail($sformatf(
           "word %0d of slot %0d (ordinal %0d) of %s written twice", q.word, q.slot, k, r.name()));
      return;
    end
    r.wmask[key] = 1'b1;
    r.words[k]++;
    r.last_wr[k] = cyc;
    if (!r.in_error()) begin
      buf_word_t x;
      x = exp_prog_word(r, k, q.word);
      if (q.wdata !== x) begin
        int b;
        for (b = 0; b < WB; b++) if (q.wdata[b*8+:8] !== x[b*8+:8]) break;
        fail($sformatf(
             "slot %0d word %0d (ordinal %0d, sect %0d) of %s: byte %0d is %h, %s %h %s",
             q.slot,
             q.word,
             k,
             r.dense[k],
             r.name(),
             b,
             q.wdata[b*8+:8],
             "host data (or zero past A(t)) is",
             x[b*8+:8],
             "(DMA chapter, Program fetch, Data)"
             ));
      end
    end
    update_done(r, cyc);
  endfunction

  function void buf_read(buf_req_t q);
    dma_dlv_rec d;
    if (q.we) fail($sformatf("buffer read port request with we (slot %0d)", q.slot));
    if (!slot_own.exists(q.slot) || (slot_own[q.slot].kind != OWN_DLV)) begin
      fail($sformatf(
           "buffer read of slot %0d word %0d, which no delivery in the DMA holds", q.slot, q.word));
      return;
    end
    d = dlvs[slot_own[q.slot].idx];
    if (!d.busy()) fail($sformatf("buffer read of slot %0d outside its delivery", q.slot));
    if (d.d.erased) begin
      fail($sformatf(
           "buffer read of slot %0d word %0d for erased %s %s",
           q.slot,
           q.word,
           d.name(),
           "(DMA chapter, Read delivery, Write data: all-ones without reading)"
           ));
    end
    if (q.word >= (d.rbytes + WB - 1) / WB) begin
      fail($sformatf(
           "buffer read of word %0d of slot %0d beyond the sector's %0d bytes (%s)",
           q.word,
           q.slot,
           d.nbytes,
           d.name()
           ));
    end
  endfunction

  function idn_slot_t nxt_lookup(idn_slot_t s);
    owner_t o;
    dma_prog_rec r;
    if (!slot_own.exists(s) || (slot_own[s].kind != OWN_PROG)) begin
      fail($sformatf(
           "next-slot lookup of slot %0d, which is in no live program chain %s",
           s,
           "(freed or never reserved: DMA chapter, Program fetch, Errors and abort)"
           ));
      return idn_slot_t'($urandom_range(CFG.BUF_SECTORS - 1));
    end
    o = slot_own[s];
    r = progs[o.idx];
    if (o.k == r.nsec - 1) begin
      fail($sformatf(
           "next-slot lookup of slot %0d, the last of the chain of %s %s",
           s,
           r.name(),
           "(its successor is never written: DMA chapter, Program fetch)"
           ));
    end
    return idn_slot_t'(nxt_tab[s]);
  endfunction

  // pres: the cycle the job was first presented (a job presented before an abort may be
  // taken after it).
  function void enc_job(idn_enc_job_t j, longint unsigned cyc, longint unsigned pres = 0);
    dma_prog_rec r;
    int k;
    idn_atag_t a;
    n_enc++;
    log($sformatf("encode job slot %0d tag %0d sect %0d t %0d", j.slot, j.tag, j.sect, j.t));
    if (!act_prog.exists(j.tag) || !progs[act_prog[j.tag]].accepted) begin
      fail($sformatf("encode job for tag %0d slot %0d with no program of the tag", j.tag, j.slot));
      return;
    end
    r = progs[act_prog[j.tag]];
    if (r.f.raw) begin
      fail($sformatf(
           "encode job (slot %0d) for raw %s (DMA chapter, Program fetch, Data)", j.slot, r.name()
           ));
      return;
    end
    k = -1;
    foreach (r.slots[i]) if (r.slots[i] == j.slot) k = i;
    if (k < 0) begin
      fail($sformatf("encode job slot %0d is not in the chain of %s", j.slot, r.name()));
      return;
    end
    a = idn_make_atag(r.f.die, r.f.block, r.f.page, idn_sect_t'(r.dense[k]));
    if ((j.sect != r.dense[k]) || (j.t != r.f.t) || (j.atag != a)) begin
      fail($sformatf(
           "encode job slot %0d (ordinal %0d) of %s: sect %0d t %0d atag %h, %s %0d %0d %h",
           j.slot,
           k,
           r.name(),
           j.sect,
           j.t,
           j.atag,
           "expected",
           r.dense[k],
           r.f.t,
           a
           ));
    end
    if (r.enc_seen[k]) fail($sformatf("second encode job for slot %0d of %s", j.slot, r.name()));
    if (r.is_discard()) begin
      fail($sformatf(
           "encode job for slot %0d of %s %s",
           j.slot,
           r.name(),
           "(copyback chapter, DMA: a discard fetch takes no sector)"
           ));
    end
    if (r.f.reenc && r.aborted && (pres > r.abort_cycle + SLACK)) begin
      fail($sformatf(
           "encode job for slot %0d of %s presented at cycle %0d after the abort at %0d %s",
           j.slot,
           r.name(),
           pres,
           r.abort_cycle,
           "(copyback chapter, DMA: no further encode job)"
           ));
    end
    if (r.f.reenc) n_reenc_jobs++;
    if (r.words[k] != r.mwords) begin
      fail($sformatf(
           "encode job for slot %0d (ordinal %0d) of %s with %0d of %0d words %s",
           j.slot,
           k,
           r.name(),
           r.words[k],
           r.mwords,
           "written (DMA chapter, Program fetch, Data)"
           ));
    end
    if (r.in_error() && (r.last_wr[k] > r.mark_cycle() + SLACK)) begin
      fail($sformatf(
           "encode job for slot %0d of %s, which landed at cycle %0d after the %s %0d %s",
           j.slot,
           r.name(),
           r.last_wr[k],
           "error at cycle",
           r.mark_cycle(),
           "(DMA chapter, Program fetch, Errors and abort: discarded)"
           ));
    end
    r.enc_seen[k] = 1'b1;
    r.enc_out++;
  endfunction

  function void enc_done(idn_enc_done_t d, longint unsigned cyc);
    dma_prog_rec r;
    int k;
    if (!act_prog.exists(d.tag)) begin
      fail($sformatf("bench: encode done of tag %0d with no program", d.tag));
      return;
    end
    r = progs[act_prog[d.tag]];
    k = -1;
    foreach (r.slots[i]) if (r.slots[i] == d.slot) k = i;
    if (k < 0) return;
    r.enc_out--;
    r.enc_done[k] = 1'b1;
    update_done(r, cyc);
  endfunction

  function void try_close(dma_prog_rec r);
    if (r.closed) return;
    if (((r.pulse_ok == 1) && (r.ev_ready == 1)) ||
        ((r.pulse_err == 1) && (r.ev_drained == 1) && (r.frees == r.nsec))) begin
      r.closed = 1'b1;
      if (act_prog.exists(r.f.tag) && (act_prog[r.f.tag] == r.idx)) act_prog.delete(r.f.tag);
    end
  endfunction

  function bit prog_ok_checks(dma_prog_rec r, longint unsigned cyc, string what);
    if (r.must_err()) begin
      fail($sformatf(
           "%s without error for %s, in error since cycle %0d %s",
           what,
           r.name(),
           r.mark_cycle(),
           "(DMA chapter, Program fetch, Errors and abort)"
           ));
      return 1'b0;
    end
    if (!r.all_done || (r.done_cycle >= cyc)) begin
      fail($sformatf(
           "%s for %s before every sector was %s (DMA chapter, Program fetch, %s)",
           what,
           r.name(),
           r.f.raw ? "written" : "encoded (last enc_done)",
           "Completion"
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void prog_ready(idn_tag_t tag, bit err, longint unsigned cyc);
    dma_prog_rec r;
    log($sformatf("prog_ready tag %0d err %0d", tag, err));
    if (!act_prog.exists(tag) || !progs[act_prog[tag]].accepted) begin
      fail($sformatf("prog_ready (err %0d) for tag %0d with no program in the DMA", err, tag));
      return;
    end
    r = progs[act_prog[tag]];
    if (!err) begin
      void'(prog_ok_checks(r, cyc, "prog_ready"));
      r.pulse_ok++;
      if (r.pulse_ok > 1) fail($sformatf("second prog_ready for %s", r.name()));
    end else begin
      if (!r.may_err()) begin
        fail($sformatf("prog_ready with err for %s, which had no error beat and no abort", r.name()
             ));
      end
      if (r.frees != r.nsec) begin
        fail($sformatf(
             "prog_ready with err for %s after %0d of %0d chain slots freed %s",
             r.name(),
             r.frees,
             r.nsec,
             "(DMA chapter, Program fetch, Errors and abort)"
             ));
      end
      r.pulse_err++;
      if (r.pulse_err > 1) fail($sformatf("second prog_ready with err for %s", r.name()));
    end
    if ((r.pulse_ok + r.pulse_err) > 1) fail($sformatf("prog_ready both ways for %s", r.name()));
    try_close(r);
  endfunction

  function bit axi_err_expected(dma_prog_rec r);
    return r.err_axi && (!r.aborted || (r.err_cycle <= r.abort_cycle));
  endfunction

  function void prog_ev(dma_prog_rec r, idn_dma_ev_t e, longint unsigned cyc);
    case (e.ev)
      IDN_DEV_PROG_READY: begin
        void'(prog_ok_checks(r, cyc, "PROG_READY"));
        r.ev_ready++;
        if (r.ev_ready > 1) fail($sformatf("second PROG_READY for %s", r.name()));
      end
      IDN_DEV_AXI_ERR: begin
        if (!r.err_axi) fail($sformatf("AXI_ERR for %s without an error beat", r.name()));
        r.ev_axierr++;
        if (r.ev_axierr > 1) begin
          fail($sformatf(
               "second AXI_ERR for %s %s",
               r.name(),
               "(DMA chapter, Program fetch, Errors and abort: one event)"
               ));
        end
      end
      IDN_DEV_DRAINED: begin
        if (!r.may_err()) fail($sformatf("DRAINED for %s without error or abort", r.name()));
        if (r.frees != r.nsec) begin
          fail($sformatf(
               "DRAINED for %s after %0d of %0d chain slots freed %s",
               r.name(),
               r.frees,
               r.nsec,
               "(DMA chapter, Program fetch, Errors and abort)"
               ));
        end
        if (axi_err_expected(r) && (r.ev_axierr == 0)) begin
          fail($sformatf("DRAINED for %s before its AXI_ERR", r.name()));
        end
        r.ev_drained++;
        if (r.ev_drained > 1) fail($sformatf("second DRAINED for %s", r.name()));
      end
      default: fail($sformatf("DELIVERED (sect %0d) for %s", e.sect, r.name()));
    endcase
    try_close(r);
  endfunction

  function bit dlv_tag(idn_tag_t tag);
    return dlv_tag_list.exists(tag);
  endfunction

  function void dlv_ev(idn_dma_ev_t e, longint unsigned cyc);
    idn_tag_t tag;
    tag = e.tag;
    case (e.ev)
      IDN_DEV_DELIVERED: begin
        dma_dlv_rec d;
        d = null;
        foreach (dlv_tag_list[tag][i]) begin
          dma_dlv_rec c;
          c = dlvs[dlv_tag_list[tag][i]];
          if ((d == null) && c.accepted && !c.delivered && !c.drain_acc && (c.d.sect == e.sect))
            d = c;
        end
        if (d == null) begin
          fail($sformatf(
               "DELIVERED for tag %0d sect %0d, which has no delivery in the DMA", tag, e.sect));
          return;
        end
        if ((d.wr_out != 0) || (d.nwritten != d.nbytes) || ((d.wr_reqs == 0) && !d.xonly)) begin
          fail($sformatf(
               "DELIVERED for %s with %0d responses outstanding and %0d of %0d %s",
               d.name(),
               d.wr_out,
               d.nwritten,
               d.nbytes,
               "bytes written (DMA chapter, Read delivery, Responses)"
               ));
        end
        if (d.err_resp || d.must_fail) begin
          fail($sformatf(
               "DELIVERED for %s, which %s (DMA chapter, Read delivery, %s)",
               d.name(),
               d.err_resp ? "had an error response" : "inherited its tag's error",
               "Errors and abort"
               ));
        end else if (d.mark_evt && (d.last_rsp_cycle > d.mark_cycle + SLACK)) begin
          fail($sformatf(
               "DELIVERED for %s, busy at the error or abort of its tag at cycle %0d %s",
               d.name(),
               d.mark_cycle,
               "(DMA chapter, Read delivery, Errors and abort)"
               ));
        end
        d.delivered = 1'b1;
        dlv_bytes += d.nbytes;
        last_dlv_ev = cyc;
      end
      IDN_DEV_AXI_ERR: begin
        if (!dlv_errseen.exists(tag)) begin
          fail($sformatf("AXI_ERR for delivery tag %0d without an error response", tag));
        end
        if (!dlv_axierr.exists(tag)) dlv_axierr[tag] = 0;
        dlv_axierr[tag]++;
        if (dlv_axierr[tag] > 1) begin
          fail($sformatf(
               "second AXI_ERR for delivery tag %0d %s",
               tag,
               "(DMA chapter, Read delivery, Errors and abort: the first response)"
               ));
        end
      end
      IDN_DEV_DRAINED: begin
        int n;
        dma_dlv_rec ep[$];
        dma_dlv_rec rep;
        n   = 0;
        rep = null;
        // Entries of the episode: not delivered, in error (or possibly), responses back, up
        // to the entry that reports DRAINED: the last busy entry of the tag in error (DMA
        // chapter, Read delivery, Errors and abort), which names its sector in the event.
        // Free and event of a retire are held in two output registers and a retire waits
        // until both are free (Responses), so every entry that retired before the reporting
        // one has had its free taken; the reporting entry's own free may still sit in its
        // register, or have been taken before the event. An entry that still holds its slot
        // and is not the reporting one was accepted after that entry retired, while the
        // event waited in its register (for instance a delivery of the stopped tag taken into
        // the entry the retire left free): it starts in error as the tag is stopped and, as
        // the last entry of the tag in error, reports a DRAINED of its own (Errors and abort;
        // recovery engine chapter, DMA counting: a further DRAINED). It stays for that one.
        foreach (dlv_tag_list[tag][i]) begin
          dma_dlv_rec c;
          c = dlvs[dlv_tag_list[tag][i]];
          if (!c.accepted || c.delivered || c.drain_acc || (c.acc_cycle >= cyc)) continue;
          if (!(c.marked || c.err_resp)) continue;
          if (c.wr_out > 0) begin
            if (c.must_fail || c.mark_evt || c.err_resp) begin
              fail($sformatf(
                   "DRAINED for tag %0d while %s, in error, has %0d %s",
                   tag,
                   c.name(),
                   c.wr_out,
                   "responses outstanding (DMA chapter, Read delivery, Errors and abort)"
                   ));
            end
            continue;
          end
          if ((rep == null) && (c.d.sect == e.sect)) rep = c;
          else if (c.freed) ep.push_back(c);
        end
        // One DRAINED per error episode: a delivery accepted by the cycle an earlier
        // reporting entry of the tag retired was busy and in error at that retire (marked by
        // the error or abort, inheriting it, or accepted in the retire's cycle), so that
        // entry was not the last and must not have reported DRAINED.
        if (rep != null) begin
          foreach (dlv_tag_list[tag][i]) begin
            dma_dlv_rec o;
            o = dlvs[dlv_tag_list[tag][i]];
            if ((o == rep) || !o.drain_rep || !o.free_pres || !o.ret_exact) continue;
            if (rep.acc_cycle <= o.ret_cycle) begin
              fail($sformatf(
                   "DRAINED for %s, accepted at cycle %0d, after %s reported DRAINED %s %0d %s",
                   rep.name(),
                   rep.acc_cycle,
                   o.name(),
                   "retiring at cycle",
                   o.ret_cycle,
                   "(DMA chapter, Read delivery, Errors and abort: one DRAINED per episode)"
                   ));
            end
          end
          rep.drain_rep = 1'b1;
          ep.push_back(rep);
          foreach (ep[i]) begin
            ep[i].drain_acc = 1'b1;
            n++;
          end
        end
        if (n == 0) begin
          fail($sformatf(
               "DRAINED for delivery tag %0d sect %0d with no entry of the tag in error %s",
               tag,
               e.sect,
               "and its responses back that reports it"
               ));
        end
        if (dlv_errseen.exists(
                tag
            ) && !dlv_abort_first.exists(
                tag
            ) && (!dlv_axierr.exists(
                tag
            ) || dlv_axierr[tag] == 0)) begin
          fail($sformatf("DRAINED for delivery tag %0d before its AXI_ERR", tag));
        end
        if (!dlv_drained.exists(tag)) dlv_drained[tag] = 0;
        dlv_drained[tag]++;
      end
      default: fail($sformatf("PROG_READY for delivery tag %0d", tag));
    endcase
  endfunction

  function void dma_ev(idn_dma_ev_t e, longint unsigned cyc);
    log($sformatf("event %s tag %0d sect %0d", ev_name(e.ev), e.tag, e.sect));
    if (e.ev == IDN_DEV_RELEASED) begin
      rel_done(e.tag, cyc);
    end else if (act_prog.exists(e.tag) && progs[act_prog[e.tag]].accepted) begin
      prog_ev(progs[act_prog[e.tag]], e, cyc);
    end else if (dlv_tag(e.tag)) begin
      dlv_ev(e, cyc);
    end else begin
      fail($sformatf("event %s for tag %0d with no command in the DMA", ev_name(e.ev), e.tag));
    end
  endfunction

  // Every cycle of the free port, before the handshake's report. A delivery's free and event
  // are loaded into their output registers when its entry retires (DMA chapter, Read
  // delivery, Responses), and the port merges the two paths' frees with the grant held until
  // taken (Shared ports), so the free is first presented the cycle after the retire at the
  // earliest. It is exactly that cycle when the port presented nothing in the cycle before
  // (the delivery path's register was empty), or a delivery's free that was taken then (the
  // register held it until that cycle, and a retire waits for the register).
  function void free_obs(bit v, bit r, idn_free_req_t q, longint unsigned cyc);
    bit dlv;
    dlv = v && slot_own.exists(q.slot) && (slot_own[q.slot].kind == OWN_DLV);
    if (dlv && !dlvs[slot_own[q.slot].idx].free_pres) begin
      dma_dlv_rec d;
      d           = dlvs[slot_own[q.slot].idx];
      d.free_pres = 1'b1;
      d.ret_cycle = cyc - 1;
      d.ret_exact = !fp_prev_v || fp_prev_dlv_take;
    end
    fp_prev_v        = v;
    fp_prev_dlv_take = dlv && r;
  endfunction

  function void free(idn_free_req_t q, longint unsigned cyc);
    owner_t o;
    n_free++;
    log($sformatf("free slot %0d prog %0d", q.slot, q.prog));
    if (!slot_own.exists(q.slot)) begin
      fail($sformatf(
           "free of slot %0d (prog %0d), which is not held: double free or %s",
           q.slot,
           q.prog,
           "never reserved (interface chapter, Buffer reservation and slot chains)"
           ));
      return;
    end
    o = slot_own[q.slot];
    if (o.kind == OWN_PROG) begin
      dma_prog_rec r;
      r = progs[o.idx];
      if (!q.prog)
        fail($sformatf("free of program slot %0d of %s with prog = 0", q.slot, r.name()));
      if (!r.may_err()) begin
        fail($sformatf(
             "free of slot %0d (ordinal %0d) of %s, which had no error or abort %s",
             q.slot,
             o.k,
             r.name(),
             "(the channel frees program slots)"
             ));
      end
      if ((r.rd_out != 0) || (rd_pres_on && (owner_of(
              rd_pres_addr
          ).kind == OWN_PROG) && (owner_of(
              rd_pres_addr
          ).idx == r.idx))) begin
        fail($sformatf(
             "free of slot %0d (ordinal %0d) of %s with %0d read beats outstanding %s",
             q.slot,
             o.k,
             r.name(),
             r.rd_out,
             "(DMA chapter, Program fetch, Errors and abort: once nothing is outstanding)"
             ));
      end
      if (r.enc_out != 0) begin
        fail($sformatf(
             "free of slot %0d of %s with %0d encode jobs not done %s",
             q.slot,
             r.name(),
             r.enc_out,
             "(DMA chapter, Program fetch, Errors and abort)"
             ));
      end
      if (o.k != r.frees) begin
        fail($sformatf(
             "free of slot %0d, ordinal %0d of the chain of %s, after %0d frees %s",
             q.slot,
             o.k,
             r.name(),
             r.frees,
             "(the chain is freed from the head)"
             ));
      end
      if ((chain_busy >= 0) && (chain_busy != r.idx)) begin
        fail($sformatf(
             "free of slot %0d of %s while the chain of %s is half freed %s",
             q.slot,
             r.name(),
             progs[chain_busy].name(),
             "(one program at a time)"
             ));
      end
      r.frees++;
      chain_busy = (r.frees == r.nsec) ? -1 : r.idx;
    end else begin
      dma_dlv_rec d;
      d = dlvs[o.idx];
      if (q.prog)
        fail($sformatf("free of delivery slot %0d of %s with prog = 1", q.slot, d.name()));
      if (!d.accepted) fail($sformatf("free of slot %0d before %s was accepted", q.slot, d.name()));
      if ((d.wr_out != 0) || (wr_pres_on && (owner_of(
              wr_pres_addr
          ).kind == OWN_DLV) && (owner_of(
              wr_pres_addr
          ).idx == d.idx))) begin
        fail($sformatf(
             "free of slot %0d of %s with %0d write responses outstanding %s",
             q.slot,
             d.name(),
             d.wr_out,
             "(interface chapter, Buffer, codec and delivery)"
             ));
      end
      if (!d.marked && !d.err_resp && (d.nwritten != d.nbytes)) begin
        fail($sformatf(
             "free of slot %0d of %s after %0d of %0d bytes written",
             q.slot,
             d.name(),
             d.nwritten,
             d.nbytes
             ));
      end
      d.freed      = 1'b1;
      d.free_cycle = cyc;
    end
    slot_own.delete(q.slot);
    freed_slots.push_back(q.slot);
  endfunction

  // Write request accepted by the AXI model. Returns the delivery record, or -1; off0 is the
  // sector byte offset of its first beat.
  function int wr_req(mem_req_t q, longint unsigned pres_cycle, output int unsigned off0);
    owner_t o0;
    dma_dlv_rec d;
    off0 = 0;
    log($sformatf("write request %h %0d beats ctx %h", q.addr, q.beats, q.ctx));
    if (!req_shape_ok(q, "write")) return -1;
    o0 = owner_of(q.addr);
    for (int i = 0; i < q.beats; i++) begin
      longint unsigned a;
      owner_t o;
      a = q.addr + i * WB;
      o = owner_of(a);
      if ((o.kind != OWN_DLV) || (o.idx != o0.idx) ||
          (o.uoff * UNIT + a % UNIT != o0.uoff * UNIT + q.addr % UNIT + i * WB)) begin
        fail($sformatf(
             "write request %h, %0d beats: beat %0d at %h is not in the host %s",
             q.addr,
             q.beats,
             i,
             a,
             "range of the same delivered sector (DMA chapter, Scatter-list position)"
             ));
        return -1;
      end
    end
    d = dlvs[o0.idx];
    if (!d.busy()) begin
      fail($sformatf("write request %h for %s, which is not in the DMA", q.addr, d.name()));
      return -1;
    end
    if ((d.must_fail || d.mark_evt) && (d.mark_cycle + SLACK < pres_cycle)) begin
      fail($sformatf(
           "write request %h presented at cycle %0d for %s, in error since %0d %s",
           q.addr,
           pres_cycle,
           d.name(),
           d.mark_cycle,
           "(DMA chapter, Read delivery, Errors and abort: no further piece)"
           ));
    end
    d.wr_out++;
    d.wr_reqs++;
    off0 = o0.uoff * UNIT + q.addr % UNIT;
    return d.idx;
  endfunction

  function void wr_beat(int idx, int unsigned off, mem_wdat_t w);
    dma_dlv_rec d;
    bit bad;
    bad = 1'b0;
    d   = dlvs[idx];
    for (int b = 0; b < WB; b++) begin
      int unsigned o;
      o = off + b;
      if (!w.strb[b]) continue;
      if (o >= d.nbytes) begin
        if (!bad) begin
          fail($sformatf(
               "byte %0d of %s written: the sector has %0d bytes %s",
               o,
               d.name(),
               d.nbytes,
               "(DMA chapter, Read delivery, Write data: strobes)"
               ));
        end
        bad = 1'b1;
        continue;
      end
      if (d.bwritten.exists(o)) begin
        if (!bad) fail($sformatf("byte %0d of %s written twice", o, d.name()));
        bad = 1'b1;
        continue;
      end
      if (w.data[b*8+:8] !== d.exp_byte(o)) begin
        if (!bad) begin
          fail($sformatf(
               "byte %0d of %s written as %h, %s %h (DMA chapter, Read delivery)",
               o,
               d.name(),
               w.data[b*8+:8],
               d.d.erased ? "all ones:" : "slot holds",
               d.exp_byte(
                   o
               )
               ));
        end
        bad = 1'b1;
      end
      d.bwritten[o] = 1'b1;
      d.nwritten++;
    end
  endfunction

  function void wr_rsp(int idx, bit err, longint unsigned cyc);
    dma_dlv_rec d;
    d = dlvs[idx];
    d.wr_out--;
    d.last_rsp_cycle = cyc;
    if (err) begin
      d.err_resp  = 1'b1;
      d.must_fail = 1'b1;
      if (!dlv_errseen.exists(d.d.tag)) dlv_errseen[d.d.tag] = 1'b1;
      if (!tag_stop.exists(d.d.tag)) tag_stop[d.d.tag] = cyc;
      need_rel[d.d.tag] = 1'b1;
      mark_tag(d.d.tag, cyc);
    end
  endfunction

  function void mark_tag(idn_tag_t tag, longint unsigned cyc);
    if (!dlv_tag_list.exists(tag)) return;
    foreach (dlv_tag_list[tag][i]) begin
      dma_dlv_rec c;
      c = dlvs[dlv_tag_list[tag][i]];
      if (c.busy() && !c.drain_acc && !c.mark_evt) begin
        c.marked     = 1'b1;
        c.mark_evt   = 1'b1;
        c.mark_cycle = cyc;
      end
    end
  endfunction

  function void abort(idn_tag_t tag, longint unsigned cyc);
    log($sformatf("abort tag %0d", tag));
    if (!tag_stop.exists(tag)) tag_stop[tag] = cyc;
    need_rel[tag] = 1'b1;
    if (act_prog.exists(tag)) begin
      dma_prog_rec r;
      r = progs[act_prog[tag]];
      if (r.accepted && (r.pulse_ok == 0) && !r.aborted) begin
        r.aborted     = 1'b1;
        r.abort_cycle = cyc;
      end
    end
    if (dlv_tag_list.exists(tag)) begin
      bit busy;
      busy = 1'b0;
      foreach (dlv_tag_list[tag][i]) if (dlvs[dlv_tag_list[tag][i]].busy()) busy = 1'b1;
      if (busy && !dlv_errseen.exists(tag)) dlv_abort_first[tag] = 1'b1;
      mark_tag(tag, cyc);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------
  function bit dlv_resolved(dma_dlv_rec d);
    return !d.presented || (d.accepted && d.freed && (d.delivered || d.drain_acc));
  endfunction

  function bit all_done();
    foreach (progs[i]) if (progs[i].presented && !progs[i].closed) return 1'b0;
    foreach (dlvs[i]) if (!dlv_resolved(dlvs[i])) return 1'b0;
    if (rel_pend.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function string pending();
    string s;
    int n;
    s = "";
    n = 0;
    foreach (rel_pend[tag]) s = {s, $sformatf("; release of tag %0d without RELEASED", tag)};
    foreach (progs[i]) begin
      dma_prog_rec r;
      r = progs[i];
      if (r.presented && !r.closed && (n < 4)) begin
        int nw;
        int ne;
        nw = 0;
        ne = 0;
        foreach (r.words[k]) if (r.words[k] == r.mwords) nw++;
        foreach (r.enc_done[k]) if (r.enc_done[k]) ne++;
        s = {
          s,
          $sformatf(
              "; %s: accepted %0d, %0d/%0d sectors landed, %0d encoded,",
              r.name(),
              r.accepted,
              nw,
              r.nsec,
              ne
          )
        };
        s = {
          s,
          $sformatf(
              " %0d reads out, err %0d abort %0d, frees %0d, pulses %0d/%0d,",
              r.rd_out,
              r.err_axi,
              r.aborted,
              r.frees,
              r.pulse_ok,
              r.pulse_err
          )
        };
        s = {s, $sformatf(" events R%0d E%0d D%0d", r.ev_ready, r.ev_axierr, r.ev_drained)};
        n++;
      end
    end
    foreach (dlvs[i]) begin
      dma_dlv_rec d;
      d = dlvs[i];
      if (!dlv_resolved(d) && (n < 8)) begin
        s = {
          s,
          $sformatf(
              "; %s: accepted %0d, %0d/%0d bytes, %0d requests, %0d out, %s",
              d.name(),
              d.accepted,
              d.nwritten,
              d.nbytes,
              d.wr_reqs,
              d.wr_out,
              $sformatf(
                  "marked %0d, freed %0d, delivered %0d", d.marked, d.freed, d.delivered
              )
          )
        };
        n++;
      end
    end
    return s;
  endfunction

  // The test releases a read command's tag once all its deliveries are resolved.
  function void release_dlv_tag(idn_tag_t tag);
    if (dlv_errseen.exists(
            tag
        ) && !dlv_abort_first.exists(
            tag
        ) && (!dlv_axierr.exists(
            tag
        ) || (dlv_axierr[tag] != 1))) begin
      fail($sformatf(
           "delivery tag %0d had an error response but %0d AXI_ERR events %s",
           tag,
           dlv_axierr.exists(
               tag
           ) ? dlv_axierr[tag] : 0,
           "(DMA chapter, Read delivery, Errors and abort)"
           ));
    end
    dlv_tag_list.delete(tag);
    dlv_errseen.delete(tag);
    dlv_abort_first.delete(tag);
    dlv_axierr.delete(tag);
    dlv_drained.delete(tag);
  endfunction

  function void final_check();
    x_final();
    foreach (progs[i]) begin
      dma_prog_rec r;
      r = progs[i];
      if (!r.presented) continue;
      if (!r.closed) begin
        fail($sformatf("%s never completed%s", r.name(), pending()));
        continue;
      end
      if (r.pulse_ok == 1) begin
        if ((r.ev_axierr != 0) || (r.ev_drained != 0) || (r.frees != 0)) begin
          fail($sformatf(
               "%s ready, but with AXI_ERR %0d, DRAINED %0d, %0d frees",
               r.name(),
               r.ev_axierr,
               r.ev_drained,
               r.frees
               ));
        end
        if (r.expect_err) fail($sformatf("%s ready despite its injected read error", r.name()));
        for (int k = 0; k < r.nsec; k++) begin
          if (!r.f.raw && !r.enc_seen[k])
            fail($sformatf("%s: no encode job for slot %0d", r.name(), r.slots[k]));
        end
      end else begin
        if (axi_err_expected(r) && (r.ev_axierr != 1)) begin
          fail($sformatf(
               "%s: %0d AXI_ERR events, expected one %s",
               r.name(),
               r.ev_axierr,
               "(DMA chapter, Program fetch, Errors and abort)"
               ));
        end
        if (r.ev_ready != 0) fail($sformatf("%s: PROG_READY and an error outcome", r.name()));
      end
    end
    foreach (dlvs[i]) begin
      dma_dlv_rec d;
      d = dlvs[i];
      if (!d.presented) continue;
      if (!d.accepted || !d.freed) begin
        fail($sformatf(
             "%s never finished (accepted %0d, freed %0d)%s",
             d.name(),
             d.accepted,
             d.freed,
             pending()
             ));
        continue;
      end
      if (!d.delivered && !d.drain_acc) begin
        fail($sformatf(
             "%s freed without DELIVERED and no DRAINED of its tag followed %s",
             d.name(),
             "(DMA chapter, Read delivery, Errors and abort)"
             ));
      end
      if (!d.delivered && !d.marked && !d.err_resp) begin
        fail($sformatf("%s not delivered, with no error or abort of its tag", d.name()));
      end
    end
    begin
      int tags[$];
      foreach (dlv_tag_list[tag]) tags.push_back(tag);
      foreach (tags[i]) release_dlv_tag(idn_tag_t'(tags[i]));
    end
  endfunction
endclass

// idn_codec_buf_model: the buffer manager as seen by the codec's NUM_LANES + 1 client ports.
// Each port is granted at random (probability grant_pct, per port and cycle); a granted
// write updates the slot at once, a granted read returns the word BUF_RD_LAT cycles after
// the grant (in request order, no back-pressure). Records the cycle and port of every lane
// read response per slot, and flags reads of slots that are marked not readable and writes
// of slots that hold no job (a write after the job's result or before its acceptance would
// corrupt a slot that belongs to another unit).
class idn_codec_buf_model;
  virtual idn_codec_if vif;
  buf_word_t mem[CFG.BUF_SECTORS][SLOT_WORDS];
  int unsigned grant_pct;
  // pending read responses per port: data and due cycle
  buf_word_t rsp_q[NPORT][$];
  longint rsp_due[NPORT][$];
  int unsigned rsp_slot[NPORT][$];
  int unsigned rsp_word[NPORT][$];
  // per slot: last lane read response cycle and port, read counts
  longint last_rd[CFG.BUF_SECTORS];
  int last_port[CFG.BUF_SECTORS];
  bit no_read[CFG.BUF_SECTORS];  // a lane read or any write of this slot is an error (erased)
  bit owned[CFG.BUF_SECTORS];  // the slot's job is in the codec: writes allowed
  bit stale[CFG.BUF_SECTORS];  // the slot's job was aborted: late writes tolerated
  int unsigned lane_reads[NPORT];
  int unsigned writes[NPORT];
  int unsigned errors;
  // per lane port: cycle of each response of word last_word[slot] (end of a sector)
  int unsigned last_word[CFG.BUF_SECTORS];
  longint sector_end[NL][$];

  string first_err;
  int trace_slot;  // +trace_slot=<n>: print every request to slot n

  function void err(string why);
    errors++;
    $display("ERROR [%0d] %s", vif.cycle, why);
    if (first_err == "") first_err = $sformatf("[%0d] %s", vif.cycle, why);
  endfunction

  function new(virtual idn_codec_if vif);
    this.vif = vif;
    grant_pct = 100;
    errors = 0;
    if (!$value$plusargs("trace_slot=%d", trace_slot)) trace_slot = -1;
    foreach (last_rd[s]) begin
      last_rd[s]   = -1;
      last_port[s] = -1;
      no_read[s]   = 1'b0;
      owned[s]     = 1'b0;
      stale[s]     = 1'b0;
      last_word[s] = SLOT_WORDS - 1;
    end
  endfunction

  // Loads an area into a slot: word w holds bytes w*WB .. (byte 0 in the low bits); bytes
  // past the area up to the end of its last word are zero, later words are filled with fill
  // (random garbage the codec must not depend on).
  function void load(int unsigned slot, const ref byte unsigned area[], input bit rand_tail);
    int unsigned nw;
    nw = (area.size() + WB - 1) / WB;
    for (int unsigned w = 0; w < SLOT_WORDS; w++) begin
      buf_word_t v;
      v = '0;
      if (w >= nw && rand_tail) for (int unsigned q = 0; q < WB; q++) v[8*q+:8] = 8'($urandom());
      for (int unsigned q = 0; q < WB; q++) if (w * WB + q < area.size()) v[8*q+:8] = area[w*WB+q];
      mem[slot][w] = v;
    end
    last_rd[slot]   = -1;
    last_port[slot] = -1;
    last_word[slot] = nw - 1;
  endfunction

  function byte unsigned get_byte(int unsigned slot, int unsigned q);
    return mem[slot][q/WB][8*(q%WB)+:8];
  endfunction

  function void flush();
    foreach (rsp_q[p]) begin
      rsp_q[p].delete();
      rsp_due[p].delete();
      rsp_slot[p].delete();
      rsp_word[p].delete();
    end
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        flush();
        vif.buf_req_ready <= '0;
        vif.buf_rsp_valid <= '0;
        continue;
      end
      for (int p = 0; p < NPORT; p++) begin
        vif.buf_req_ready[p] <= ($urandom_range(99) < grant_pct);
        if (rsp_due[p].size() > 0 && rsp_due[p][0] == vif.cycle) begin
          vif.buf_rsp[p].rdata <= rsp_q[p].pop_front();
          vif.buf_rsp_valid[p] <= 1'b1;
          void'(rsp_due[p].pop_front());
          if (p < NL) note_lane_rsp(p, rsp_slot[p].pop_front(), rsp_word[p].pop_front());
          else begin
            void'(rsp_slot[p].pop_front());
            void'(rsp_word[p].pop_front());
          end
        end else begin
          vif.buf_rsp[p].rdata <= 'x;
          vif.buf_rsp_valid[p] <= 1'b0;
        end
      end
      #1;
      for (int p = 0; p < NPORT; p++) begin
        if (vif.buf_req_valid[p] && vif.buf_req_ready[p]) accept(p, vif.buf_req[p]);
      end
    end
  endtask

  function void note_lane_rsp(int p, int unsigned slot, int unsigned word);
    last_rd[slot]   = vif.cycle;
    last_port[slot] = p;
    if (word == last_word[slot]) sector_end[p].push_back(vif.cycle);
  endfunction

  function void accept(int p, buf_req_t r);
    if (int'(r.slot) == trace_slot)
      $display(
          "[%0d] buffer port %0d %s slot %0d word %0d",
          vif.cycle,
          p,
          r.we ? "write" : "read",
          r.slot,
          r.word
      );
    if (r.slot >= CFG.BUF_SECTORS || r.word >= SLOT_WORDS) begin
      err($sformatf("buffer port %0d: slot %0d word %0d out of range", p, r.slot, r.word));
      return;
    end
    if (r.we) begin
      writes[p]++;
      if (no_read[r.slot]) begin
        err($sformatf("buffer port %0d wrote slot %0d of an erased job", p, r.slot));
      end else if (!owned[r.slot] && !stale[r.slot]) begin
        err($sformatf(
            "buffer port %0d wrote slot %0d word %0d, which holds no job", p, r.slot, r.word));
      end
      mem[r.slot][r.word] = r.wdata;
    end else begin
      if (p < NL) begin
        lane_reads[p]++;
        if (no_read[r.slot]) begin
          err($sformatf("buffer port %0d read slot %0d of an erased job", p, r.slot));
        end
      end
      rsp_q[p].push_back(mem[r.slot][r.word]);
      // the response is driven at the falling edge BUF_RD_LAT cycles on and sampled at the
      // rising edge after it
      rsp_due[p].push_back(vif.cycle + BUF_RD_LAT);
      rsp_slot[p].push_back(r.slot);
      rsp_word[p].push_back(r.word);
    end
  endfunction
endclass


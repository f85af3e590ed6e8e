// idn_codec_sb: scoreboard of the codec bench. Holds the accepted jobs by slot (a slot has
// at most one job in the codec) and checks every sector result and encode done against the
// job's expectation, which comes from the galois vectors or the reference classes:
//   erased job: ERASED, and no lane ever read its slot;
//   raw job: CLEAN, no bits corrected, slot unchanged;
//   up to t errors, expected tag: CLEAN (no error) or CORRECTED with cbits = errors, and
//     the slot holds the area (data, tag, CRC, parity, pad) and zero bytes to the end of
//     its last word;
//   every other decode job (a wrong expected tag, more than t errors, a failed galois
//     case): exactly the result of the reference decoder (UNC_ATAG, UNC_DEG, UNC_ROOTS,
//     or UNC_CRC for a miscorrection), so never CLEAN or CORRECTED;
//   every uncorrectable result: the slot holds the received area as it was loaded, bit
//     for bit (nothing of a failed correction is written back);
//   encode: data words unchanged, the spare bytes equal the reference area, zero bytes to
//     the end of the last word;
//   every job: the slot words after the area's last word unchanged.
// A job whose tag is aborted while it is in the codec is still reported once (sector result
// or encode done, with its tag and sector), with any result code and undefined slot
// contents: its owner frees the slot on that report. A result for a slot with no job or
// with a wrong tag or sector index is an error.
class idn_codec_sb;
  idn_codec_buf_model bufm;
  idn_codec_job pend[int unsigned];
  idn_codec_job done[$];
  longint abort_cycle[int unsigned];
  int unsigned free_slots[$];
  int unsigned errors;
  int unsigned n_res[idn_pkg::idn_sres_e];
  int unsigned n_enc;
  int unsigned n_dropped;
  int unsigned max_errors;
  string name;  // test name for the failure line
  string first_err;  // first error, repeated in the failure line

  function new(idn_codec_buf_model bufm);
    this.bufm = bufm;
    errors = 0;
    n_enc = 0;
    n_dropped = 0;
    max_errors = 20;
    for (int unsigned s = 0; s < CFG.BUF_SECTORS; s++) free_slots.push_back(s);
  endfunction

  function void error(string why);
    errors++;
    $display("ERROR [%0d] %s", bufm.vif.cycle, why);
    if (first_err == "") first_err = $sformatf("[%0d] %s", bufm.vif.cycle, why);
    if (errors >= max_errors) begin
      $display("IDN-TEST FAIL %s: %0d errors, first %s", name, errors, first_err);
      $fatal(1);
    end
  endfunction

  function void release_slot(int unsigned slot);
    bufm.no_read[slot] = 1'b0;
    bufm.owned[slot]   = 1'b0;
    free_slots.push_back(slot);
  endfunction

  function void accepted(idn_codec_job j);
    if (pend.exists(j.slot)) error($sformatf("slot %0d has two jobs", j.slot));
    pend[j.slot] = j;
    if (int'(j.slot) == bufm.trace_slot) $display("[%0d] accepted %s", bufm.vif.cycle, j.str());
    bufm.owned[j.slot] = 1'b1;
    bufm.stale[j.slot] = 1'b0;
    // a job of an aborted tag accepted after the abort belongs to a new command
    if (abort_cycle.exists(j.tag)) abort_cycle.delete(j.tag);
  endfunction

  // Marks the jobs of an aborted tag: each must still be reported once.
  function void abort(int unsigned tag, longint cyc);
    abort_cycle[tag] = cyc;
    foreach (pend[s]) begin
      if (pend[s].tag == tag && !pend[s].aborted) begin
        pend[s].aborted = 1'b1;
        n_dropped++;
      end
    end
  endfunction

  // The report of an aborted job: tag and sector checked, then its slot is free again.
  function bit aborted_report(idn_codec_job j, int unsigned slot, int unsigned tag,
                              int unsigned sect, string what);
    if (!j.aborted) return 1'b0;
    if (tag != j.tag || sect != j.sect)
      error($sformatf("%s of aborted %s: tag %0d sect %0d", what, j.str(), tag, sect));
    pend.delete(slot);
    release_slot(slot);
    return 1'b1;
  endfunction

  // After a reset of the codec every job in it is gone.
  function void flush();
    int unsigned slots[$];
    foreach (pend[s]) slots.push_back(s);
    foreach (slots[i]) begin
      pend.delete(slots[i]);
      release_slot(slots[i]);
    end
    foreach (bufm.stale[s]) bufm.stale[s] = 1'b0;
    abort_cycle.delete();
  endfunction

  // Compares slot bytes [first, last) with the expected area; bytes past the area up to the
  // end of its last word must be zero. Returns the number of differing bytes.
  function int unsigned slot_diff(idn_codec_job j, int unsigned first, output string msg);
    int unsigned nw;
    int unsigned nd;
    nw  = (j.area.size() + WB - 1) / WB;
    nd  = 0;
    msg = "";
    for (int unsigned q = first; q < nw * WB; q++) begin
      byte unsigned want;
      byte unsigned got;
      want = (q < j.area.size()) ? j.area[q] : 8'h00;
      got  = bufm.get_byte(j.slot, q);
      if (got != want) begin
        if (nd == 0)
          msg = $sformatf(
              "first at byte %0d (%s): %h, expected %h",
              q,
              q < CFG.SECTOR_BYTES ? "data" :
                          q < CFG.SECTOR_BYTES + 8 ? "tag/CRC" :
                          q < j.area.size() ? "parity" : "word pad",
              got,
              want
          );
        nd++;
      end
    end
    return nd;
  endfunction

  // Compares the slot with the area as it was loaded (bytes up to the end of its last word)
  // and returns the number of differing bytes.
  function int unsigned init_diff(idn_codec_job j, output string msg);
    int unsigned nw;
    int unsigned nd;
    nw  = (j.init.size() + WB - 1) / WB;
    nd  = 0;
    msg = "";
    for (int unsigned q = 0; q < nw * WB; q++) begin
      byte unsigned want;
      byte unsigned got;
      want = (q < j.init.size()) ? j.init[q] : 8'h00;
      got  = bufm.get_byte(j.slot, q);
      if (got != want) begin
        if (nd == 0) msg = $sformatf("first at byte %0d: %h, loaded %h", q, got, want);
        nd++;
      end
    end
    return nd;
  endfunction

  // The slot words after the area's last word must hold what was preloaded.
  function void check_tail(idn_codec_job j);
    int unsigned nw;
    nw = (j.area.size() + WB - 1) / WB;
    foreach (j.tail[i]) begin
      if (bufm.mem[j.slot][nw+i] != j.tail[i]) begin
        error($sformatf("%s: slot word %0d past the area changed", j.str(), nw + i));
        return;
      end
    end
  endfunction

  function void sec_result(idn_pkg::idn_sec_res_t r, longint rise);
    idn_codec_job j;
    string msg;
    int unsigned nd;
    bit delivered;
    if (!pend.exists(r.slot)) begin
      error($sformatf("sector result for idle slot %0d", r.slot));
      return;
    end
    j = pend[r.slot];
    if (aborted_report(j, r.slot, r.tag, r.sect, "sector result")) return;
    if (j.enc) begin
      error($sformatf("sector result for an encode job: %s", j.str()));
      return;
    end
    if (r.tag != j.tag || r.sect != j.sect)
      error($sformatf("%s: result tag %0d sect %0d", j.str(), r.tag, r.sect));
    if (j.erased) begin
      if (r.res != idn_pkg::IDN_SR_ERASED)
        error($sformatf("%s: %s, expected ERASED", j.str(), r.res.name()));
    end else if (j.raw) begin
      if (r.res != idn_pkg::IDN_SR_CLEAN || r.cbits != 0)
        error($sformatf("%s: raw result %s cbits %0d", j.str(), r.res.name(), r.cbits));
      j.area = j.init;
      nd = slot_diff(j, 0, msg);
      if (nd != 0) error($sformatf("%s: raw slot changed in %0d bytes, %s", j.str(), nd, msg));
    end else if (j.exp_exact) begin
      if (r.res != j.exp_res)
        error($sformatf(
              "%s: %s, expected %s (reference decoder)", j.str(), r.res.name(), j.exp_res.name()));
    end else if (j.exp_ok) begin
      idn_pkg::idn_sres_e want;
      want = (j.nerr == 0) ? idn_pkg::IDN_SR_CLEAN : idn_pkg::IDN_SR_CORRECTED;
      if (r.res != want || r.cbits != j.nerr)
        error($sformatf(
              "%s: %s cbits %0d, expected %s cbits %0d",
              j.str(),
              r.res.name(),
              r.cbits,
              want.name(),
              j.nerr
              ));
      nd = slot_diff(j, 0, msg);
      if (nd != 0)
        error($sformatf("%s: slot differs from the area in %0d bytes, %s", j.str(), nd, msg));
    end else begin
      error($sformatf("%s: job without an expectation", j.str()));
    end
    delivered = (r.res == idn_pkg::IDN_SR_CLEAN) || (r.res == idn_pkg::IDN_SR_CORRECTED);
    if (!j.exp_ok && !j.raw && !j.erased && delivered)
      error($sformatf("%s: %0d errors delivered as %s", j.str(), j.nerr, r.res.name()));
    if (!delivered && r.res != idn_pkg::IDN_SR_ERASED) begin
      nd = init_diff(j, msg);
      if (nd != 0)
        error($sformatf(
              "%s: %s, but the slot changed in %0d bytes, %s", j.str(), r.res.name(), nd, msg));
    end
    check_tail(j);
    n_res[r.res]++;
    j.t_res = rise;
    j.t_last_rd = bufm.last_rd[j.slot];
    j.lane = bufm.last_port[j.slot];
    done.push_back(j);
    pend.delete(r.slot);
    release_slot(r.slot);
  endfunction

  function void enc_result(idn_pkg::idn_enc_done_t e, longint rise);
    idn_codec_job j;
    string msg;
    int unsigned nd;
    if (!pend.exists(e.slot)) begin
      error($sformatf("encode done for idle slot %0d", e.slot));
      return;
    end
    j = pend[e.slot];
    if (aborted_report(j, e.slot, e.tag, e.sect, "encode done")) return;
    if (!j.enc) begin
      error($sformatf("encode done for a decode job: %s", j.str()));
      return;
    end
    if (e.tag != j.tag || e.sect != j.sect)
      error($sformatf("%s: encode done tag %0d sect %0d", j.str(), e.tag, e.sect));
    nd = slot_diff(j, 0, msg);
    if (nd != 0) error($sformatf("%s: encoded area differs in %0d bytes, %s", j.str(), nd, msg));
    check_tail(j);
    n_enc++;
    j.t_res = rise;
    done.push_back(j);
    pend.delete(e.slot);
    release_slot(e.slot);
  endfunction
endclass

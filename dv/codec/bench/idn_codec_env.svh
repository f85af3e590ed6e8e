// idn_codec_env: the codec bench environment: buffer model, one decode driver per channel,
// the encode driver, the result sink, the scoreboard and the reference sector model. Builds
// jobs from galois vector cases or from random sectors encoded by the reference classes,
// loads their slots and queues them; waits for the codec to drain; applies reset and abort.
class idn_codec_env;
  virtual idn_codec_if vif;
  idn_codec_buf_model bufm;
  idn_codec_sb sb;
  idn_codec_dec_driver dec_drv[NCH];
  idn_codec_enc_driver enc_drv;
  idn_codec_res_sink sink;
  idn_ref_pkg::idn_ref_sector sec;
  int unsigned erased_thresh;
  int unsigned next_ch;
  int unsigned busy_limit;  // jobs in the codec or queued, at most
  localparam int unsigned IDLE_CYCLES = 20;
  localparam int unsigned IDLE_WAIT = 5000;

  function new(virtual idn_codec_if vif);
    this.vif = vif;
    bufm = new(vif);
    sb = new(bufm);
    foreach (dec_drv[c]) dec_drv[c] = new(vif, sb, c);
    enc_drv = new(vif, sb);
    sink = new(vif, sb);
    sec = new(CFG.GF_M, CFG.SECTOR_BYTES);
    erased_thresh = 48;
    next_ch = 0;
    busy_limit = CFG.BUF_SECTORS;
  endfunction

  task start();
    vif.ctl <= '0;
    vif.abort_valid <= 1'b0;
    vif.abort_tag <= '0;
    vif.dec_job_valid <= '0;
    vif.enc_job_valid <= '0;
    vif.sec_res_ready <= 1'b0;
    vif.enc_done_ready <= 1'b0;
    vif.buf_req_ready <= '0;
    vif.buf_rsp_valid <= '0;
    set_ctl();
    fork
      bufm.run();
      foreach (dec_drv[c]) begin
        automatic int cc = c;
        fork
          dec_drv[cc].run();
        join_none
      end
      enc_drv.run();
      sink.run();
    join_none
  endtask

  function void set_ctl();
    idn_pkg::idn_ctl_t c;
    c = '0;
    c.scr_en = 1'b1;
    c.erased_thresh = idn_pkg::IDN_ZCNT_W'(erased_thresh);
    vif.ctl <= c;
  endfunction

  // Back-pressure knobs: buffer grant probability, result ready probability, job gaps.
  function void pressure(int unsigned grant_pct, int unsigned ready_pct, int unsigned gap_pct);
    bufm.grant_pct = grant_pct;
    sink.ready_pct = ready_pct;
    foreach (dec_drv[c]) dec_drv[c].gap_pct = gap_pct;
    enc_drv.gap_pct = gap_pct;
  endfunction

  function int unsigned queued();
    int unsigned n;
    n = sb.pend.size() + enc_drv.q.size() + (enc_drv.cur != null);
    foreach (dec_drv[c]) n += dec_drv[c].q.size() + (dec_drv[c].cur != null);
    return n;
  endfunction

  // Waits for a free slot and the busy limit; returns the slot.
  task get_slot(output int unsigned slot);
    while (sb.free_slots.size() == 0 || queued() >= busy_limit) @(negedge vif.clk);
    slot = sb.free_slots.pop_front();
  endtask

  // A zero count above the threshold for a decoded sector: the zero bits of the area
  // scrambled with some seed (as the PHY adapter counts them), at least threshold + 1.
  function int unsigned live_zero_count(const ref byte unsigned rx[]);
    byte unsigned s [];
    int unsigned  z;
    s = rx;
    idn_ref_pkg::idn_ref_scr::apply(s, idn_ref_pkg::idn_ref_scr::seed(
                                    $urandom_range(31), $urandom_range(1023), $urandom_range(255), 0
                                    ));
    z = idn_ref_pkg::idn_ref_scr::zero_count(s);
    return (z > erased_thresh) ? z : erased_thresh + 1;
  endfunction

  // Expected result of a decode job that is not a plain correction (a wrong expected tag,
  // more than t errors, a case galois failed): the reference decoder's verdict on the
  // received area with the job's expected tag.
  function void expect_ref(idn_codec_job j);
    byte unsigned corr  [];
    int unsigned  cbits;
    if (j.exp_ok) return;
    j.exp_exact = 1'b1;
    j.exp_res   = sec.decode(j.init, j.t, j.atag, corr, cbits);
  endfunction

  // Queues a prepared job: loads its slot and hands it to a driver.
  task submit(idn_codec_job j);
    int unsigned nw;
    bufm.load(j.slot, j.init, 1'b1);
    nw = (j.init.size() + WB - 1) / WB;
    j.tail.delete();
    for (int unsigned w = nw; w < SLOT_WORDS; w++) j.tail.push_back(bufm.mem[j.slot][w]);
    if (j.enc) begin
      enc_drv.q.push_back(j);
    end else begin
      bufm.no_read[j.slot] = j.erased;
      j.ch = next_ch;
      next_ch = (next_ch + 1) % NCH;
      dec_drv[j.ch].q.push_back(j);
    end
  endtask

  // Decode job from a vector case (received area rx, expected area, galois verdict)
  task dec_case(idn_ref_pkg::idn_ref_case c, int unsigned tag, int unsigned sect);
    idn_codec_job j;
    j = new();
    get_slot(j.slot);
    j.tag = tag;
    j.sect = sect;
    j.t = c.t;
    j.atag = c.atag;
    j.nerr = c.nerr;
    j.init = c.rx;
    j.area = c.area;
    j.exp_ok = c.gal_ok && c.nerr <= c.t;
    expect_ref(j);
    j.zero_cnt = live_zero_count(c.rx);
    j.what = $sformatf("case %0d", c.id);
    submit(j);
  endtask

  // Encode job from a vector case: the data of its area; spare bytes preloaded with garbage
  task enc_case(idn_ref_pkg::idn_ref_case c, int unsigned tag, int unsigned sect);
    idn_codec_job j;
    j = new();
    get_slot(j.slot);
    j.enc = 1'b1;
    j.tag = tag;
    j.sect = sect;
    j.t = c.t;
    j.atag = c.atag;
    j.area = c.area;
    j.init = c.area;
    for (int unsigned q = CFG.SECTOR_BYTES; q < j.init.size(); q++) j.init[q] = 8'($urandom());
    j.what = $sformatf("case %0d", c.id);
    submit(j);
  endtask

  // Random decode job: random data and tag encoded by the reference, nerr distinct random
  // positions flipped (with pad_first, the first one in the last lane block, which holds
  // the pad bits, or in the stored bits of the partial first block);
  // bad_atag makes the expected tag differ (UNC_ATAG expected when nerr <= t).
  task dec_random(int unsigned t, int unsigned nerr, bit bad_atag, int unsigned tag,
                  int unsigned sect, bit pad_first = 1'b0);
    idn_codec_job j;
    byte unsigned data[];
    idn_ref_pkg::idn_ref_bch code;
    bit used[int unsigned];
    code = sec.code(t);
    j = new();
    get_slot(j.slot);
    j.tag = tag;
    j.sect = sect;
    j.t = t;
    j.atag = $urandom();
    data = new[CFG.SECTOR_BYTES];
    foreach (data[q]) data[q] = 8'($urandom());
    sec.encode(data, j.atag, t, j.area);
    j.init = j.area;
    while (used.size() < nerr) begin
      int unsigned p;
      if (pad_first && used.size() == 0) begin
        // the last lane block (positions 0 .. p-1, with the e pad bits) or the stored bits
        // of the first, partial block (the highest positions)
        int unsigned first_bits;
        first_bits = (code.n_st % CFG.LANE_W == 0) ? CFG.LANE_W : code.n_st % CFG.LANE_W;
        if ($urandom_range(1)) p = $urandom_range(CFG.LANE_W - 1);
        else p = code.n_st - 1 - $urandom_range(first_bits - 1);
      end else begin
        p = $urandom_range(code.n_st - 1);
      end
      if (!used.exists(p)) begin
        used[p] = 1'b1;
        idn_ref_pkg::idn_ref_bch::flip_bit(j.init, code.pos_to_bit(p));
      end
    end
    j.nerr   = nerr;
    j.exp_ok = (nerr <= t) && !bad_atag;
    if (bad_atag) j.atag = j.atag ^ (32'h1 << $urandom_range(31));
    expect_ref(j);
    if (bad_atag && nerr <= t && j.exp_res != idn_pkg::IDN_SR_UNC_ATAG)
      sb.error($sformatf("reference: wrong tag with %0d errors gives %s", nerr, j.exp_res.name()));
    // one job in eight sits just above the erased threshold
    j.zero_cnt = ($urandom_range(7) == 0) ? erased_thresh + 1 : live_zero_count(j.init);
    j.what = $sformatf("random%s", bad_atag ? " bad-atag" : "");
    submit(j);
  endtask

  // Decode job with t + 1 errors that fails only at the root count: the reference decoder
  // finds a locator of degree at most t whose roots among the n' positions differ from its
  // degree, and at least min_roots of them (so the Chien engine reports error words that
  // must not be written back). Random patterns are drawn until one qualifies (at most
  // max_tries, then the job fails the test). UNC_ROOTS expected; the scoreboard checks the
  // slot is left as it was read. deg and roots: the reference locator's degree and roots.
  task dec_unc_roots(int unsigned t, int unsigned min_roots, int unsigned tag, int unsigned sect,
                     output int unsigned deg, output int unsigned roots, output int unsigned tries);
    localparam int unsigned MAX_TRIES = 400;
    idn_codec_job j;
    byte unsigned data[];
    byte unsigned corr[];
    int unsigned pos[$];
    idn_ref_pkg::idn_ref_bch code;
    idn_ref_pkg::idn_ref_dec_e v;
    code = sec.code(t);
    j = new();
    get_slot(j.slot);
    j.tag = tag;
    j.sect = sect;
    j.t = t;
    j.atag = $urandom();
    data = new[CFG.SECTOR_BYTES];
    tries = 0;
    do begin
      bit used[int unsigned];
      foreach (data[q]) data[q] = 8'($urandom());
      sec.encode(data, j.atag, t, j.area);
      j.init = j.area;
      while (used.size() < t + 1) begin
        int unsigned p;
        p = $urandom_range(code.n_st - 1);
        if (!used.exists(p)) begin
          used[p] = 1'b1;
          idn_ref_pkg::idn_ref_bch::flip_bit(j.init, code.pos_to_bit(p));
        end
      end
      v = code.decode(j.init, corr, deg, pos);
      tries++;
    end while (!(v == idn_ref_pkg::IDN_REF_DEC_ROOTS && pos.size() >= min_roots) &&
               tries < MAX_TRIES);
    roots = pos.size();
    if (v != idn_ref_pkg::IDN_REF_DEC_ROOTS || roots < min_roots)
      sb.error(
          $sformatf(
          "reference: no t+1 pattern at t = %0d with a root failure and %0d roots", t, min_roots));
    j.nerr   = t + 1;
    j.exp_ok = 1'b0;
    expect_ref(j);
    if (j.exp_res != idn_pkg::IDN_SR_UNC_ROOTS)
      sb.error($sformatf("reference: root-failure pattern gives %s", j.exp_res.name()));
    j.zero_cnt = live_zero_count(j.init);
    j.what = $sformatf("unc-roots deg %0d roots %0d", deg, roots);
    submit(j);
  endtask

  // Decode job whose stored CRC field does not match its data and tag, BCH-encoded as it
  // is, with nerr <= t errors: the BCH decoder finds a codeword and only the CRC check can
  // reject it, as for a miscorrection of more than t errors. UNC_CRC expected (from the
  // reference decoder). The mismatch is a flipped bit of the data or of the CRC field.
  task dec_badcrc(int unsigned t, int unsigned nerr, int unsigned tag, int unsigned sect);
    idn_codec_job j;
    byte unsigned data[];
    byte unsigned msg[];
    idn_ref_pkg::idn_ref_bch code;
    bit used[int unsigned];
    code = sec.code(t);
    j = new();
    get_slot(j.slot);
    j.tag = tag;
    j.sect = sect;
    j.t = t;
    j.atag = $urandom();
    data = new[CFG.SECTOR_BYTES];
    foreach (data[q]) data[q] = 8'($urandom());
    sec.message(data, j.atag, msg);
    if ($urandom_range(1))
      idn_ref_pkg::idn_ref_bch::flip_bit(msg, 8 * (CFG.SECTOR_BYTES + 4) + $urandom_range(31));
    else idn_ref_pkg::idn_ref_bch::flip_bit(msg, $urandom_range(8 * CFG.SECTOR_BYTES - 1));
    code.encode(msg, j.area);
    j.init = j.area;
    while (used.size() < nerr) begin
      int unsigned p;
      p = $urandom_range(code.n_st - 1);
      if (!used.exists(p)) begin
        used[p] = 1'b1;
        idn_ref_pkg::idn_ref_bch::flip_bit(j.init, code.pos_to_bit(p));
      end
    end
    j.nerr = nerr;
    expect_ref(j);
    if (j.exp_res != idn_pkg::IDN_SR_UNC_CRC)
      sb.error($sformatf("reference: CRC mismatch with %0d errors gives %s", nerr, j.exp_res.name()
               ));
    j.zero_cnt = live_zero_count(j.init);
    j.what = "bad-crc";
    submit(j);
  endtask

  // Random encode job
  task enc_random(int unsigned t, int unsigned tag, int unsigned sect);
    idn_codec_job j;
    byte unsigned data[];
    j = new();
    get_slot(j.slot);
    j.enc = 1'b1;
    j.tag = tag;
    j.sect = sect;
    j.t = t;
    j.atag = $urandom();
    data = new[CFG.SECTOR_BYTES];
    foreach (data[q]) data[q] = 8'($urandom());
    sec.encode(data, j.atag, t, j.area);
    j.init = j.area;
    for (int unsigned q = CFG.SECTOR_BYTES; q < j.init.size(); q++) j.init[q] = 8'($urandom());
    j.what = "random";
    submit(j);
  endtask

  // Erased job (zero count at or below the threshold) or, with boundary, exactly at it;
  // raw job: a received area with errors, reported CLEAN and left as it is.
  task dec_special(bit raw, int unsigned t, int unsigned tag, int unsigned sect);
    idn_codec_job j;
    j = new();
    get_slot(j.slot);
    j.tag = tag;
    j.sect = sect;
    j.t = t;
    j.atag = $urandom();
    j.init = new[sec.area_bytes(t)];
    foreach (j.init[q]) j.init[q] = raw ? 8'($urandom()) : 8'hFF;
    j.raw = raw;
    j.erased = !raw;
    j.zero_cnt = raw ? live_zero_count(j.init) : $urandom_range(erased_thresh);
    if (!raw && $urandom_range(1)) j.zero_cnt = erased_thresh;
    j.area = j.init;
    j.what = raw ? "raw" : $sformatf("erased zcnt %0d", j.zero_cnt);
    submit(j);
  endtask

  // Waits until every queued job has its result; fails after max_cycles.
  task drain(longint max_cycles, string what);
    longint t0;
    t0 = vif.cycle;
    while (queued() != 0) begin
      @(negedge vif.clk);
      if (vif.cycle - t0 > max_cycles) begin
        sb.error($sformatf("%s: %0d jobs not finished after %0d cycles", what, queued(), max_cycles
                 ));
        foreach (sb.pend[s]) $display("  pending %s", sb.pend[s].str());
        return;
      end
    end
    // results after the last expected one are errors: watch a little longer; then the
    // codec must become idle on the buffer and result ports (an aborted job may still be
    // finishing its reads) and stay idle for IDLE_CYCLES
    begin
      int unsigned quiet;
      quiet = 0;
      t0 = vif.cycle;
      while (quiet < IDLE_CYCLES) begin
        @(negedge vif.clk);
        #1;
        if (vif.buf_req_valid != '0 || vif.sec_res_valid || vif.enc_done_valid) quiet = 0;
        else quiet++;
        if (vif.cycle - t0 > IDLE_WAIT) begin
          sb.error($sformatf(
                   "%s: codec not idle %0d cycles after its last result (buffer %b)",
                   what,
                   IDLE_WAIT,
                   vif.buf_req_valid
                   ));
          return;
        end
      end
    end
  endtask

  task do_reset(int unsigned cycles);
    @(negedge vif.clk);
    vif.rst_n <= 1'b0;
    foreach (dec_drv[c]) dec_drv[c].flush();
    enc_drv.flush();
    sb.flush();
    repeat (cycles) @(negedge vif.clk);
    bufm.flush();
    vif.rst_n <= 1'b1;
  endtask

  task abort(int unsigned tag);
    foreach (dec_drv[c]) dec_drv[c].drop_tag(tag);
    enc_drv.drop_tag(tag);
    @(negedge vif.clk);
    vif.abort_valid <= 1'b1;
    vif.abort_tag   <= idn_pkg::IDN_TAG_W'(tag);
    // jobs of the tag held by a driver at this edge are withdrawn only if not yet offered;
    // the abort takes effect at the next rising edge
    sb.abort(tag, vif.cycle);
    @(negedge vif.clk);
    vif.abort_valid <= 1'b0;
  endtask
endclass

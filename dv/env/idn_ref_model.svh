// idn_ref_model: transaction-level reference model of the block, written from the
// specification. predict() takes each command in submission order (the firmware keeps
// commands that touch one block in one ring, whose fetch order is the submission order)
// and fills in its expected completion (status, failed and erased masks, corrected bits,
// retries, small results) and the expected host buffer (read data = the data programmed
// earlier, all ones for an erased sector, failed sectors left as the fill pattern). It
// owns the error injection into the die models, so it knows every injected bit error and
// status failure. check_flash() checks a programmed page on the die: each sector area at
// column i*A(t), descrambled, holds data | address tag | CRC-32; the BCH parity is checked
// when the BCH reference classes are compiled in (define IDN_ENV_HAVE_REF). The XOR
// contexts are a model of their own (xm), which predict() updates and reads.
class idn_ref_model;
  string name = "ref";
  idn_nand_pkg::idn_nand_die die[NUM_DIES];
  idn_reg_model regs;
  idn_ref_page pages[longint];
  idn_xor_model xm;
  int unsigned pend_prog_fail[NUM_DIES][2];
  int unsigned pend_erase_fail[NUM_DIES][2];
  logic [31:0] feat[NUM_DIES][int];
  bit parity_notice = 0;
  int unsigned n_flash_checked;
  int unsigned n_parity_skipped;
  int unsigned n_parity_checked;
`ifdef IDN_ENV_HAVE_REF
  idn_ref_pkg::idn_ref_sector bch;  // reference encoder and decoder (dv/ref)
`endif

  function new(idn_reg_model regs);
    this.regs = regs;
    xm = new();
  endfunction

  function void err(string msg);
    idn_env_log::err(name, msg);
  endfunction

  static function longint key(int unsigned d, int unsigned p, int unsigned b, int unsigned pg);
    return (longint'(d) << 40) | (longint'(p) << 36) | (longint'(b) << 16) | longint'(pg);
  endfunction

  function idn_ref_page pg(int unsigned d, int unsigned p, int unsigned b, int unsigned g);
    longint k = key(d, p, b, g);
    if (!pages.exists(k)) pages[k] = new();
    return pages[k];
  endfunction

  function int unsigned area(int unsigned t);
    return idn_area_bytes(CFG, t);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------------------
  // n new bit errors in sector i of a page, at distinct positions of the sector area of
  // strength t. where: 0 anywhere, 1 in the parity bytes, 2 in the last lane block, 3 half
  // in the parity and half in the last lane block.
  function void inject_errors(int unsigned d, int unsigned p, int unsigned b, int unsigned g,
                              int unsigned i, int unsigned n, int unsigned t, int where = 0,
                              bit has_clear = 0, logic [31:0] level = '0);
    idn_ref_page r = pg(d, p, b, g);
    int unsigned a = area(t);
    int unsigned lo, hi, k;
    idn_ref_page::flip_t f;
    for (int unsigned j = 0; j < n; j++) begin
      int w = (where == 3) ? ((j % 2) ? 2 : 1) : where;
      case (w)
        1: begin
          lo = 8 * (S + IDN_META_BYTES);
          hi = 8 * a;
        end
        2: begin
          lo = 8 * a - CFG.LANE_W;
          hi = 8 * a;
        end
        4: begin  // the last, partial lane beat (the whole last beat when a*8 fills it)
          lo = 8 * a - ((8 * a) % CFG.LANE_W == 0 ? CFG.LANE_W : (8 * a) % CFG.LANE_W);
          hi = 8 * a;
        end
        default: begin
          lo = 0;
          hi = 8 * a;
        end
      endcase
      // A region that earlier injections into the same sector have filled (the random test
      // injects into a page again on later reads) gives way to the whole codeword.
      for (int pass = 0; pass < 2; pass++) begin
        int unsigned used = 0;
        foreach (r.flips[i][q]) begin
          if (r.flips[i][q].bitpos >= lo && r.flips[i][q].bitpos < hi) used++;
        end
        if (used < hi - lo) break;
        if (pass == 1 || (lo == 0 && hi == 8 * a)) begin
          err($sformatf("no room for %0d bit errors in %0d positions", n, hi - lo));
          return;
        end
        lo = 0;
        hi = 8 * a;
      end
      do k = $urandom_range(hi - 1, lo); while (r.has_pos(i, k));
      f.bitpos = k;
      f.has_clear = has_clear;
      f.level = level;
      r.flips[i].push_back(f);
      die[d].inject_flip(b, p, g, i * a + k / 8, 7 - k % 8, has_clear, level);
    end
  endfunction

  // Bit errors at given area bit positions of sector i (bit k: byte k/8, bit 7 - k%8).
  function void inject_at(int unsigned d, int unsigned p, int unsigned b, int unsigned g,
                          int unsigned i, const ref int unsigned pos[$], input int unsigned t);
    idn_ref_page r = pg(d, p, b, g);
    int unsigned a = area(t);
    idn_ref_page::flip_t f;
    foreach (pos[j]) begin
      if (r.has_pos(i, pos[j])) begin
        err($sformatf("bit %0d of sector %0d injected twice", pos[j], i));
        continue;
      end
      f.bitpos = pos[j];
      f.has_clear = 0;
      f.level = '0;
      r.flips[i].push_back(f);
      die[d].inject_flip(b, p, g, i * a + pos[j] / 8, 7 - pos[j] % 8, 1'b0, '0);
    end
  endfunction

  // Bits of the last, partial lane beat of an area of strength t (LANE_W when full).
  static function int unsigned last_beat_bits(int unsigned t);
    int unsigned nb = 8 * idn_area_bytes(CFG, t);
    return (nb % CFG.LANE_W == 0) ? CFG.LANE_W : nb % CFG.LANE_W;
  endfunction

`ifdef IDN_ENV_HAVE_REF
  // The received area of a programmed sector as the codec sees it at a read level: the
  // reference encoding of its data and address tag with the injected bit errors that the
  // level does not clear (scrambling is undone before the codec, so the flips stay put).
  function void rx_area(int unsigned d, int unsigned p, int unsigned b, int unsigned g,
                        int unsigned i, logic [31:0] level, output byte unsigned rx[]);
    idn_ref_page r = pg(d, p, b, g);
    byte unsigned data[];
    if (bch == null) bch = new(CFG.GF_M, S);
    data = new[S];
    foreach (data[j]) data[j] = r.d[i][j];
    bch.encode(data, idn_make_atag(
               IDN_DIE_W'(d), IDN_BLOCK_W'(b), IDN_PAGE_W'(g), IDN_SECT_W'(p * SPP + i)), r.t, rx);
    foreach (r.flips[i][q]) begin
      int unsigned k = r.flips[i][q].bitpos;
      if (r.flips[i][q].has_clear && r.flips[i][q].level == level) continue;
      rx[k/8][7-k%8] = ~rx[k/8][7-k%8];
    end
  endfunction

  // Search for n bit errors in [lo, hi) of sector i (programmed, no errors yet) that the BCH
  // decoder takes for at most t errors elsewhere (a miscorrection to another codeword), so
  // that only the CRC or the address tag can catch it. Returns the tries used (0: none
  // found within max_tries).
  function int unsigned find_miscorrection(int unsigned d, int unsigned p, int unsigned b,
                                           int unsigned g, int unsigned i, int unsigned n,
                                           int unsigned lo, int unsigned hi, int unsigned max_tries,
                                           output int unsigned pos[$]);
    idn_ref_page r = pg(d, p, b, g);
    byte unsigned rx0[], rx[], corr[];
    int unsigned cbits;
    idn_sres_e res;
    logic [31:0] at = idn_make_atag(
        IDN_DIE_W'(d), IDN_BLOCK_W'(b), IDN_PAGE_W'(g), IDN_SECT_W'(p * SPP + i)
    );
    rx_area(d, p, b, g, i, regs.ctl().retry_default, rx0);
    for (int unsigned tr = 1; tr <= max_tries; tr++) begin
      pos.delete();
      while (pos.size() < n) begin
        int unsigned k = $urandom_range(hi - 1, lo);
        bit dup = 0;
        foreach (pos[j]) if (pos[j] == k) dup = 1;
        if (!dup) pos.push_back(k);
      end
      rx = rx0;
      foreach (pos[j]) rx[pos[j]/8][7-pos[j]%8] = ~rx[pos[j]/8][7-pos[j]%8];
      res = bch.decode(rx, r.t, at, corr, cbits);
      if (res == IDN_SR_UNC_CRC || res == IDN_SR_UNC_ATAG) return tr;
    end
    pos.delete();
    return 0;
  endfunction

  // Faster search for t+1 bit errors anywhere in sector i that the BCH decoder of strength t
  // miscorrects, on the code alone (the decoder is linear: the syndromes of the received
  // area are those of the error pattern). Per try: syndromes of the t+1 positions,
  // Berlekamp-Massey, then a splitting test (a locator of degree L has L distinct roots in
  // GF(2^m) only if it divides z^(2^m) - z: m squarings modulo the locator) before the Chien
  // search over the stored positions. Returns 1 with the positions (area bit indices) when
  // found; tried counts the patterns tried.
  function bit search_tplus1(int unsigned t, int unsigned max_tries, output int unsigned pos[$],
                             output int unsigned tried);
    idn_ref_pkg::idn_ref_bch c;
    idn_ref_pkg::idn_ref_gf  gf;
    if (bch == null) bch = new(CFG.GF_M, S);
    c = bch.code(t);
    gf = c.gf;
    tried = 0;
    for (int unsigned tr = 0; tr < max_tries; tr++) begin
      int unsigned syn[], sigma[], j[$], roots[$];
      int unsigned len;
      tried++;
      j.delete();
      while (j.size() < t + 1) begin
        int unsigned k = $urandom_range(c.n_st - 1, 0);
        bit dup = 0;
        foreach (j[q]) if (j[q] == k) dup = 1;
        if (!dup) j.push_back(k);
      end
      syn = new[2 * t];
      foreach (syn[q]) syn[q] = 0;
      foreach (j[q])
      for (int unsigned r = 0; r < 2 * t; r++) syn[r] ^= gf.alpha(longint'(j[q]) * (r + 1));
      len = c.berlekamp_massey(syn, sigma);
      if (len > t || len == 0 || sigma[len] == 0) continue;
      if (!splits(gf, sigma, len)) continue;
      c.chien(sigma, len, roots);
      if (roots.size() != len) continue;
      pos.delete();
      foreach (j[q]) pos.push_back(c.pos_to_bit(j[q]));
      return 1;
    end
    pos.delete();
    return 0;
  endfunction

  // z^(2^m) == z modulo sigma (degree len, sigma[len] != 0)?
  static function bit splits(idn_ref_pkg::idn_ref_gf gf, const ref int unsigned sigma[],
                             input int unsigned len);
    int unsigned a[], sq[], mon[];
    int unsigned li;
    if (len == 1) return 1;
    mon = new[len + 1];
    li  = gf.inv(sigma[len]);
    for (int unsigned k = 0; k <= len; k++) mon[k] = gf.mul(sigma[k], li);
    a = new[len];
    foreach (a[k]) a[k] = 0;
    a[1] = 1;
    for (int unsigned it = 0; it < gf.m; it++) begin
      sq = new[2 * len - 1];
      foreach (sq[k]) sq[k] = 0;
      for (int unsigned k = 0; k < len; k++) sq[2*k] = gf.mul(a[k], a[k]);
      for (int k = 2 * len - 2; k >= int'(len); k--) begin
        int unsigned f = sq[k];
        if (f == 0) continue;
        for (int unsigned q = 0; q <= len; q++) sq[k-len+q] ^= gf.mul(f, mon[q]);
      end
      for (int unsigned k = 0; k < len; k++) a[k] = sq[k];
    end
    for (int unsigned k = 0; k < len; k++) if (a[k] != ((k == 1) ? 1 : 0)) return 0;
    return 1;
  endfunction

  // A pattern the decoder of strength t takes for exactly t errors away from another
  // codeword whose CRC field no longer matches its data: the BCH codeword w of a message
  // with one data bit set (every other message bit zero, the CRC field too) less t of its
  // parity bits. The received area is then t bits from (stored codeword + w), whose data
  // differ in that bit and whose CRC is the stored one: the decoder corrects t bits and
  // only the CRC can catch it. Weight: wt(w) - t (about m t / 2 + 1 - t). Positions are area
  // bit indices.
  function void codeword_pattern(int unsigned t, output int unsigned pos[$]);
    idn_ref_pkg::idn_ref_bch c;
    byte unsigned msg[], area[];
    int unsigned par[$];
    if (bch == null) bch = new(CFG.GF_M, S);
    c   = bch.code(t);
    msg = new[c.msg_bytes];
    foreach (msg[q]) msg[q] = 8'h00;
    idn_ref_pkg::idn_ref_bch::flip_bit(msg, $urandom_range(8 * S - 1, 0));
    c.encode(msg, area);
    pos.delete();
    for (int unsigned k = 0; k < 8 * c.area_bytes; k++) begin
      if (!idn_ref_pkg::idn_ref_bch::get_bit(area, k)) continue;
      if (k >= 8 * c.msg_bytes) par.push_back(k);
      else pos.push_back(k);
    end
    par.shuffle();
    for (int unsigned q = t; q < par.size(); q++) pos.push_back(par[q]);
  endfunction
`endif

  // Codec outcome of a programmed sector read at a level with n active bit errors: 1 when
  // it is delivered (data in ddata), 0 when uncorrectable. Up to t errors are corrected.
  // Above t the reference decoder decides (when compiled in): the locator may fail, or
  // point at other bits (a miscorrection, caught by the CRC or the address tag); a
  // miscorrection that passed both checks would be delivered with the decoder's data. The
  // first-attempt verdict goes to c.exp_sres.
  function bit sector_outcome(idn_cmd c, int unsigned bm, int unsigned p, int unsigned i,
                              logic [31:0] level, int unsigned n, bit first,
                              output byte unsigned ddata[]);
    idn_ref_page r = pg(c.die, p, c.block, c.page);
    ddata = r.d[i];
    if (n <= c.t) return 1;
`ifdef IDN_ENV_HAVE_REF
    begin
      byte unsigned rx[], corr[];
      int unsigned cbits;
      idn_sres_e   res;
      rx_area(c.die, p, c.block, c.page, i, level, rx);
      res = bch.decode(
          rx,
          c.t,
          idn_make_atag(
              IDN_DIE_W'(c.die),
              IDN_BLOCK_W'(c.block),
              IDN_PAGE_W'(c.page),
              IDN_SECT_W'(p * SPP + i)
          ),
          corr,
          cbits
      );
      if (first) c.exp_sres[bm] = int'(res);
      if (res == IDN_SR_CLEAN || res == IDN_SR_CORRECTED) begin
        // Undetected miscorrection (both checks passed): delivered with the decoder's data.
        idn_env_log::info(
            name, $sformatf(
            "%s: sector %0d: %0d errors decode to a codeword that passes the CRC", c.str(), bm, n));
        ddata = new[S];
        foreach (ddata[j]) ddata[j] = corr[j];
        return 1;
      end
    end
`endif
    return 0;
  endfunction

  function void inject_prog_fail(int unsigned d, int unsigned p);
    die[d].fail_prog[p]++;
    pend_prog_fail[d][p]++;
  endfunction

  function void inject_erase_fail(int unsigned d, int unsigned p);
    die[d].fail_erase[p]++;
    pend_erase_fail[d][p]++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Validity (interface chapter, descriptor)
  // ---------------------------------------------------------------------------------------
  function bit invalid(idn_cmd c);
    bit data_op, ecc_op;
    logic [31:0] pl_sect;
    int unsigned need, have;
    bit ro = c.opc == IDN_OPC_XOR_READOUT;
    if (c.bad_rsvd) return 1;
    if (!(c.opc inside {[IDN_OPC_READ : IDN_OPC_COPYBACK]})) return 1;
    // An XOR read-out ignores die, block, page, t and the retry bytes.
    if (!ro && c.die >= NUM_DIES) return 1;
    if (c.flags[3:1] != 0) return 1;
    if (xor_invalid(c)) return 1;
    data_op = c.opc inside {IDN_OPC_READ, IDN_OPC_PROGRAM, IDN_OPC_ERASE, IDN_OPC_RAW_READ,
                            IDN_OPC_RAW_PROGRAM, IDN_OPC_XOR_READOUT, IDN_OPC_COPYBACK};
    ecc_op = c.opc inside {IDN_OPC_READ, IDN_OPC_PROGRAM, IDN_OPC_COPYBACK};
    if (data_op && (c.plane_mask[1:0] == 0 || c.plane_mask[7:2] != 0)) return 1;
    if (data_op && CFG.PLANES < 2 && c.plane_mask[1]) return 1;
    if (ecc_op && (c.t < CFG.T_MIN || c.t > CFG.T_MAX)) return 1;
    if (c.is_rd() || c.is_pg() || c.is_cb()) begin
      pl_sect = '0;
      for (int p = 0; p < 2; p++)
      if (c.plane_mask[p]) pl_sect |= ((32'(1) << SPP) - 1) << (IDN_SPP_MAX * p);
      if (c.sect_mask == 0 || (c.sect_mask & ~pl_sect) != 0) return 1;
      need = c.need_bytes();
      have = 0;
      foreach (c.seg[j]) have += c.seg[j].len * 64;
      if (have < need) return 1;
    end
    if (!ro && c.page >= (1 << regs.get(idn_reg_model::ADDR_FMT) [3:0])) return 1;
    // Copyback destination (idn_cb_dst_t): die, t, page bits, reserved bytes 17 and 23, not
    // the source page.
    if (c.is_cb()) begin
      if (c.dst_die >= NUM_DIES || c.cb_rsvd) return 1;
      if (c.dst_t < CFG.T_MIN || c.dst_t > CFG.T_MAX) return 1;
      if (c.dst_page >= (1 << regs.get(idn_reg_model::ADDR_FMT) [3:0])) return 1;
      // Onto its own source page: same die, block and page.
      if (c.dst_die == c.die && c.dst_block == c.block && c.dst_page == c.page) return 1;
    end
    return 0;
  endfunction

  // The XOR control byte's rules (interface chapter, descriptor): byte 15 is the feature
  // address of set and get features and the address byte of read ID; it must be zero on the
  // other opcodes without XOR control. On a read, a program and an XOR read-out: a context
  // the configuration has, xop 3 reserved, reserved bits zero, clear only with an
  // accumulate and not on a parity program, neither xop nor clear on a read-out.
  function bit xor_invalid(idn_cmd c);
    logic [7:0] x = c.feat_addr;
    int unsigned xop = x[3:2];
    if (c.opc inside {IDN_OPC_READ_ID, IDN_OPC_SET_FEAT, IDN_OPC_GET_FEAT}) return 0;
    if (!(c.opc inside {IDN_OPC_READ, IDN_OPC_PROGRAM, IDN_OPC_XOR_READOUT})) return x != 0;
    if (x[1:0] >= idn_xor_model::NCTX) return 1;
    if (xop == 3 || x[6:4] != 0) return 1;
    if (x[7] && xop == IDN_XOP_NONE) return 1;
    if (c.opc == IDN_OPC_PROGRAM && xop == IDN_XOP_ONLY && x[7]) return 1;
    if (c.opc == IDN_OPC_XOR_READOUT && (xop != 0 || x[7])) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Prediction
  // ---------------------------------------------------------------------------------------
  function void predict(idn_cmd c);
    c.exp_status = IDN_ST_OK;
    c.exp_result = '0;
    c.exp_erased = '0;
    c.exp_tot = 0;
    c.exp_max = 0;
    c.exp_retries = 0;
    c.chk_result = 1;
    c.chk_cbits = 1;
    c.chk_retries = 1;
    if (invalid(c)) begin
      c.exp_status = IDN_ST_INVALID;
      c.chk_data   = 0;
      c.chk_cbits  = 0;
      return;
    end
    case (c.opc)
      IDN_OPC_READ, IDN_OPC_RAW_READ: predict_read(c);
      IDN_OPC_PROGRAM, IDN_OPC_RAW_PROGRAM: predict_prog(c);
      IDN_OPC_XOR_READOUT: predict_readout(c);
      IDN_OPC_COPYBACK: predict_cb(c);
      IDN_OPC_ERASE: predict_erase(c);
      IDN_OPC_READ_ID: c.exp_result = die[c.die].id_word(c.feat_addr);
      IDN_OPC_READ_STATUS: begin
        // The status byte of an idle die after a successful operation: WP#, RDY, ARDY.
        c.exp_result = 32'h0000_00E0;
      end
      IDN_OPC_SET_FEAT: begin
        feat[c.die][int'(c.feat_addr)] = c.sect_mask;
        c.chk_result = 0;
      end
      IDN_OPC_GET_FEAT: begin
        c.exp_result = feat[c.die].exists(int'(c.feat_addr)) ? feat[c.die][int'(c.feat_addr)] : 0;
      end
      default: c.chk_result = 0;  // reset: no result defined
    endcase
  endfunction

  function void predict_prog(idn_cmd c);
    int unsigned k = 0;
    logic [1:0] failp = '0;
    int unsigned xc = c.xctx();
    if (c.xop() == IDN_XOP_ONLY) begin
      // Parity program: the context's selected sectors are the page's data. A poisoned
      // context: XOR_POISONED, no NAND operation (the page stays erased).
      c.chk_cbits = 0;
      if (xm.poisoned[xc]) begin
        c.exp_status = IDN_ST_XOR_POISONED;
        c.chk_result = 0;
        return;
      end
      xm.selected(xc, c.sect_mask, c.wdata);
    end
    if (c.xop() == IDN_XOP_ACC) begin
      int unsigned q = 0;
      if (c.xclear()) xm.clear(xc);
      for (int b = 0; b < 32; b++) begin
        if (!c.sect_mask[b]) continue;
        xm.acc(xc, dense(b), c.wdata, q * S);
        q++;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (!c.plane_mask[p]) continue;
      if (pend_prog_fail[c.die][p] != 0) begin
        pend_prog_fail[c.die][p]--;
        failp[p] = 1;
      end
    end
    if (failp != 0) begin
      c.exp_status = IDN_ST_PROG_FAIL;
      c.exp_result = 32'(failp);
    end
    c.chk_cbits = 0;
    for (int b = 0; b < 32; b++) begin
      int unsigned p = b / IDN_SPP_MAX;
      int unsigned i = b % IDN_SPP_MAX;
      idn_ref_page r;
      if (!c.sect_mask[b]) continue;
      r = pg(c.die, p, c.block, c.page);
      if (r.st[i] != idn_ref_page::PG_ERASED)
        err($sformatf("%s: program of a non-erased sector %0d", c.str(), b));
      if (failp[p]) r.st[i] = idn_ref_page::PG_UNKNOWN;
      else begin
        r.st[i] = c.is_raw() ? idn_ref_page::PG_RAW : idn_ref_page::PG_PROG;
        r.t = c.t;
        r.d[i] = new[c.is_raw() ? area(c.t) : S];
        foreach (r.d[i][j]) r.d[i][j] = c.wdata[k*c.stride()+j];
      end
      k++;
    end
  endfunction

  function void predict_erase(idn_cmd c);
    logic [1:0] failp = '0;
    for (int p = 0; p < 2; p++) begin
      if (!c.plane_mask[p]) continue;
      if (pend_erase_fail[c.die][p] != 0) begin
        pend_erase_fail[c.die][p]--;
        failp[p] = 1;
      end
      foreach (pages[k]) begin
        if ((k >> 40) != c.die || ((k >> 36) & 15) != p || ((k >> 16) & 16'hFFFF) != c.block)
          continue;
        if (failp[p]) pages[k].set_all(idn_ref_page::PG_UNKNOWN);
        else pages[k].erase();
      end
    end
    c.chk_cbits = 0;
    if (failp != 0) begin
      c.exp_status = IDN_ST_ERASE_FAIL;
      c.exp_result = 32'(failp);
    end
  endfunction

  // Read: per selected sector, from the page state and the injected errors. With retry
  // enabled, attempt j (1-based) reads at level retry_tab[(first + j - 1) mod 16].
  function void predict_read(idn_cmd c);
    int unsigned k = 0;
    int unsigned sr = c.stride();
    int unsigned attempts = c.retry_ctl[7] ? c.retry_ctl[3:0] : 0;
    int unsigned used = 0;
    bit failed_any = 0;
    idn_ctl_t ctl = regs.ctl();
    int unsigned xc = c.xctx();
    // An accumulate-only read has no host buffer: its sectors are modelled as a read's, and
    // none is checked in (or may be written to) host memory.
    c.exp_buf = new[c.nsect() * sr];
    c.exp_chk = new[c.nsect() * sr];
    if (c.xop() != IDN_XOP_NONE && c.xclear()) xm.clear(xc);
    foreach (c.exp_buf[j]) begin
      c.exp_buf[j] = c.fill;
      c.exp_chk[j] = 1;
    end
    for (int b = 0; b < 32; b++) begin
      int unsigned p = b / IDN_SPP_MAX;
      int unsigned i = b % IDN_SPP_MAX;
      idn_ref_page r;
      int unsigned n, fixed_at;
      bit ok;
      byte unsigned dd[];
      if (!c.sect_mask[b]) continue;
      r = pg(c.die, p, c.block, c.page);
      c.inj_err[b] = r.nerr(i, ctl.retry_default);
      if (c.is_raw()) begin
        // Raw: the area as stored, injected bit errors included; the pad of the stride is
        // not defined. Only raw-programmed and erased pages have a known content here.
        int unsigned a = area(c.t);
        for (int j = 0; j < sr; j++) c.exp_chk[k*sr+j] = (j < a);
        if (r.st[i] == idn_ref_page::PG_RAW && r.t == c.t) begin
          for (int j = 0; j < a; j++) c.exp_buf[k*sr+j] = r.d[i][j];
        end else if (r.st[i] == idn_ref_page::PG_ERASED) begin
          for (int j = 0; j < a; j++) c.exp_buf[k*sr+j] = 8'hFF;
        end else begin
          for (int j = 0; j < sr; j++) c.exp_chk[k*sr+j] = 0;
        end
        foreach (r.flips[i][f]) begin
          int unsigned q = r.flips[i][f].bitpos;
          if (r.flips[i][f].has_clear && r.flips[i][f].level == ctl.retry_default) continue;
          if (q / 8 < a) c.exp_buf[k*sr+q/8][7-q%8] = ~c.exp_buf[k*sr+q/8][7-q%8];
        end
        c.chk_cbits = 0;
        k++;
        continue;
      end
      case (r.st[i])
        idn_ref_page::PG_ERASED: begin
          if (r.nerr(i, ctl.retry_default) > ctl.erased_thresh)
            err($sformatf("%s: test injected more errors than the erased threshold", c.str()));
          c.exp_erased[b] = 1;
          for (int j = 0; j < S; j++) c.exp_buf[k*S+j] = 8'hFF;
          if (c.xop() != IDN_XOP_NONE) xm.acc_ones(xc, dense(b));
        end
        idn_ref_page::PG_PROG: begin
          if (r.t != c.t)
            err($sformatf("%s: page written at t %0d read at t %0d", c.str(), r.t, c.t));
          n  = r.nerr(i, ctl.retry_default);
          ok = sector_outcome(c, b, p, i, ctl.retry_default, n, 1, dd);
          if (!ok) c.never_good[b] = 1;
          fixed_at = 0;
          for (int unsigned a = 1; !ok && a <= attempts; a++) begin
            logic [31:0] lv = ctl.retry_tab[(c.retry_first[3:0]+a-1)%16];
            n = r.nerr(i, lv);
            if (sector_outcome(c, b, p, i, lv, n, 0, dd)) begin
              ok = 1;
              fixed_at = a;
            end
          end
          if (ok && n > c.t) begin
            c.chk_cbits = 0;  // delivered after a miscorrection: its bit count is the decoder's
          end
          if (ok) begin
            for (int j = 0; j < S; j++) c.exp_buf[k*S+j] = dd[j];
            if (c.xop() != IDN_XOP_NONE) xm.acc(xc, dense(b), dd);
            c.exp_tot += n;
            if (n > c.exp_max) c.exp_max = n;
            if (fixed_at > used) used = fixed_at;
          end else begin
            failed_any = 1;
            c.exp_result[b] = 1;
          end
        end
        default: begin  // unknown content: nothing to check for this sector
          for (int j = 0; j < S; j++) c.exp_chk[k*S+j] = 0;
          if (c.xop() != IDN_XOP_NONE) xm.poison(xc, "member sector of unknown content");
          c.any_status = 1;
          c.alt_status = '{IDN_ST_OK, IDN_ST_UNCORR};
          c.chk_result = 0;
          c.chk_cbits  = 0;
        end
      endcase
      k++;
    end
    if (failed_any) begin
      c.exp_status = IDN_ST_UNCORR;
      used = attempts;
      // An accumulating read that ends uncorrectable poisons its context.
      if (c.xop() != IDN_XOP_NONE) xm.poison(xc, $sformatf("%s uncorrectable", c.str()));
    end
    if (c.no_host()) c.chk_data = 0;
    c.exp_retries = used;
    if (used != 0) c.chk_cbits = 0;  // corrected bits over several attempts: not defined
    if (c.exp_tot > 16'hFFFF) c.exp_tot = 16'hFFFF;
  endfunction

  // Copyback (copyback chapter): the source read as a read without host data, except that
  // every attempt reads the whole selection (a retry re-reads every selected sector) and the
  // outcome is that of one attempt: OK when every selected sector of an attempt is clean or
  // corrected; an erased source sector fails at once without retry; otherwise the next retry
  // level while attempts are left, else UNCORR with the failed sectors of the last attempt.
  // result, erased_mask, retries and the corrected-bit total and maximum describe the last
  // attempt. After an OK read the destination program: PROG_FAIL with the failing planes
  // (the destination page is then unknown) or OK, and the destination page then holds the
  // source's corrected sector data at the destination's t. c.cb_prog is the destination
  // program as a program command, for the flash check after the completion.
  function void predict_cb(idn_cmd c);
    idn_ctl_t ctl = regs.ctl();
    int unsigned attempts = c.retry_ctl[7] ? c.retry_ctl[3:0] : 0;
    logic [31:0] failed, erased;
    int unsigned tot, mx, a;
    bit unknown = 0, miscorr = 0, done = 0;
    byte unsigned data[32][];
    logic [1:0] failp = '0;
    c.chk_data = 0;
    for (a = 0; !done; a++) begin
      logic [31:0] lv = (a == 0) ? ctl.retry_default : ctl.retry_tab[(c.retry_first[3:0]+a-1)%16];
      failed = '0;
      erased = '0;
      tot = 0;
      mx = 0;
      miscorr = 0;
      for (int b = 0; b < 32; b++) begin
        int unsigned p = b / IDN_SPP_MAX;
        int unsigned i = b % IDN_SPP_MAX;
        idn_ref_page r;
        int unsigned n;
        byte unsigned dd[];
        if (!c.sect_mask[b]) continue;
        r = pg(c.die, p, c.block, c.page);
        n = r.nerr(i, lv);
        if (a == 0) c.inj_err[b] = n;
        case (r.st[i])
          idn_ref_page::PG_ERASED: begin
            if (n > ctl.erased_thresh)
              err($sformatf("%s: test injected more errors than the erased threshold", c.str()));
            erased[b] = 1;
            failed[b] = 1;
          end
          idn_ref_page::PG_PROG: begin
            if (r.t != c.t)
              err($sformatf("%s: page written at t %0d copied at t %0d", c.str(), r.t, c.t));
            if (sector_outcome(c, b, p, i, lv, n, a == 0, dd)) begin
              data[b] = dd;
              tot += n;
              if (n > mx) mx = n;
              if (n > c.t) miscorr = 1;
            end else begin
              failed[b] = 1;
              if (a == 0) c.never_good[b] = 1;
            end
          end
          default: unknown = 1;
        endcase
      end
      if (failed == 0 || erased != 0 || a >= attempts || unknown) done = 1;
    end
    a--;  // the last attempt's index: the retries used
    c.exp_retries = a;
    c.exp_tot = (tot > 16'hFFFF) ? 16'hFFFF : tot;
    c.exp_max = mx;
    if (miscorr) c.chk_cbits = 0;  // delivered after a miscorrection: the decoder's count
    if (unknown) begin
      // A source sector of unknown content: the outcome is not defined; the destination
      // becomes unknown too.
      c.any_status  = 1;
      c.alt_status  = '{IDN_ST_OK, IDN_ST_UNCORR, IDN_ST_PROG_FAIL};
      c.chk_result  = 0;
      c.chk_cbits   = 0;
      c.chk_retries = 0;
      set_cb_dst(c, idn_ref_page::PG_UNKNOWN, data);
      return;
    end
    if (failed != 0) begin
      c.exp_status = IDN_ST_UNCORR;
      c.exp_result = failed;
      c.exp_erased = erased;
      c.cb_no_prog = 1;
      return;
    end
    for (int p = 0; p < 2; p++) begin
      if (!c.plane_mask[p]) continue;
      if (pend_prog_fail[c.dst_die][p] != 0) begin
        pend_prog_fail[c.dst_die][p]--;
        failp[p] = 1;
      end
    end
    if (failp != 0) begin
      c.exp_status = IDN_ST_PROG_FAIL;
      c.exp_result = 32'(failp);
    end
    set_cb_dst(c, idn_ref_page::PG_PROG, data, failp);
  endfunction

  // Destination pages of a copyback whose read succeeded: the source data at the
  // destination t (planes in failp unknown), and the program command the flash check uses.
  function void set_cb_dst(idn_cmd c, idn_ref_page::state_e st, const ref byte unsigned data[32][],
                           input logic [1:0] failp = '0);
    idn_cmd q = new();
    int unsigned k = 0;
    q.opc = IDN_OPC_PROGRAM;
    q.die = c.dst_die;
    q.plane_mask = c.plane_mask;
    q.block = c.dst_block;
    q.page = c.dst_page;
    q.sect_mask = c.sect_mask;
    q.t = c.dst_t;
    q.tag = c.tag;
    q.wdata = new[c.nsect() * S];
    for (int b = 0; b < 32; b++) begin
      int unsigned p = b / IDN_SPP_MAX;
      int unsigned i = b % IDN_SPP_MAX;
      idn_ref_page r;
      if (!c.sect_mask[b]) continue;
      r = pg(c.dst_die, p, c.dst_block, c.dst_page);
      if (r.st[i] != idn_ref_page::PG_ERASED)
        err($sformatf("%s: copyback onto a non-erased sector %0d", c.str(), b));
      if (st == idn_ref_page::PG_PROG && !failp[p]) begin
        r.st[i] = idn_ref_page::PG_PROG;
        r.t = c.dst_t;
        r.d[i] = new[S];
        foreach (r.d[i][j]) r.d[i][j] = data[b][j];
        foreach (r.d[i][j]) q.wdata[k*S+j] = data[b][j];
      end else begin
        r.st[i] = idn_ref_page::PG_UNKNOWN;
      end
      k++;
    end
    c.cb_prog = q;
  endfunction

  // A copyback that ends without its program (a failed read, an abort or a timeout before
  // the program): the destination stays erased.
  function void cb_cancel(idn_cmd c, idn_status_e st);
    c.exp_status  = st;
    c.exp_result  = '0;
    c.exp_erased  = '0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    c.cb_no_prog  = 1;
    for (int b = 0; b < 32; b++) begin
      idn_ref_page r;
      if (!c.sect_mask[b]) continue;
      r = pg(c.dst_die, b / IDN_SPP_MAX, c.dst_block, c.dst_page);
      r.st[b%IDN_SPP_MAX] = idn_ref_page::PG_ERASED;
      r.d[b%IDN_SPP_MAX].delete();
    end
  endfunction

  // XOR read-out: the selected context sectors in the buffer; a poisoned context completes
  // XOR_POISONED and writes nothing (the buffer keeps its fill pattern).
  function void predict_readout(idn_cmd c);
    int unsigned xc = c.xctx();
    c.chk_result = 0;  // no result field is defined for a read-out
    c.chk_cbits = 0;
    c.exp_buf = new[c.need_bytes()];
    c.exp_chk = new[c.need_bytes()];
    foreach (c.exp_buf[j]) begin
      c.exp_buf[j] = c.fill;
      c.exp_chk[j] = 1;
    end
    if (xm.poisoned[xc]) begin
      c.exp_status = IDN_ST_XOR_POISONED;
      return;
    end
    xm.selected(xc, c.sect_mask, c.exp_buf);
  endfunction

  // The end of an accumulate without its last word (abort, AXI error on a program's fetch,
  // a timeout) poisons its context; a parity program or a plain command is not one.
  function void xor_cancel(idn_cmd c, string why);
    if (c.xop() == IDN_XOP_ACC || (c.is_rd() && c.xop() == IDN_XOP_ONLY))
      xm.poison(c.xctx(), $sformatf("%s: %s", c.str(), why));
  endfunction

  // An AXI error ends the command: contents of its buffer and masks are not defined.
  function void expect_axi_err(idn_cmd c);
    if (c.is_pg()) xor_cancel(c, "AXI error on the program data fetch");
    c.exp_status  = IDN_ST_AXI_ERR;
    c.chk_result  = 0;
    c.chk_cbits   = 0;
    c.chk_retries = 0;
    foreach (c.exp_chk[j]) c.exp_chk[j] = 0;
    if (c.is_pg()) begin
      for (int b = 0; b < 32; b++) begin
        idn_ref_page r;
        if (!c.sect_mask[b]) continue;
        r = pg(c.die, b / IDN_SPP_MAX, c.block, c.page);
        r.st[b%IDN_SPP_MAX] = idn_ref_page::PG_UNKNOWN;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Flash contents after a successful program
  // ---------------------------------------------------------------------------------------
  function void check_flash(idn_cmd c);
    idn_ctl_t ctl = regs.ctl();
    int unsigned a = area(c.t);
    int unsigned k = 0;
    for (int b = 0; b < 32; b++) begin
      int unsigned p = b / IDN_SPP_MAX;
      int unsigned i = b % IDN_SPP_MAX;
      byte unsigned x[];
      int unsigned bad = 0;
      int first = -1;
      logic [31:0] at, crc, crc_got, at_got;
      if (!c.sect_mask[b]) continue;
      x = new[a];
      foreach (x[j]) x[j] = die[c.die].peek(c.block, p, c.page, i * a + j);
      n_flash_checked++;
      if (c.is_raw()) begin
        foreach (x[j])
        if (x[j] != c.wdata[k*c.stride()+j]) begin
          bad++;
          if (first < 0) first = j;
        end
        if (bad != 0)
          err($sformatf(
              "%s: raw sector %0d: %0d of %0d bytes on the die differ (first %0d)",
              c.str(),
              b,
              bad,
              a,
              first
              ));
        k++;
        continue;
      end
      if (ctl.scr_en)
        idn_nand_pkg::idn_scrambler::apply(
            x, a, idn_scr_seed(
            IDN_DIE_W'(c.die), IDN_BLOCK_W'(c.block), IDN_PAGE_W'(c.page), IDN_SECT_W'(dense(b))));
      for (int j = 0; j < S; j++)
      if (x[j] != c.wdata[k*S+j]) begin
        bad++;
        if (first < 0) first = j;
      end
      if (bad != 0) begin
        err($sformatf(
            "%s: sector %0d: %0d of %0d data bytes on the die differ (first %0d)",
            c.str(),
            b,
            bad,
            S,
            first
            ));
        diag_index(c, b, k);
      end
      at = idn_make_atag(IDN_DIE_W'(c.die), IDN_BLOCK_W'(c.block), IDN_PAGE_W'(c.page),
                         IDN_SECT_W'(dense(b)));
      at_got = {x[S+3], x[S+2], x[S+1], x[S]};
      if (at_got != at)
        err($sformatf(
            "%s: sector %0d: address tag %08h on the die, %08h expected", c.str(), b, at_got, at));
      crc = idn_crc32::calc(x, 0, S + 4);
      crc_got = {x[S+7], x[S+6], x[S+5], x[S+4]};
      if (crc_got != crc)
        err($sformatf("%s: sector %0d: CRC %08h on the die, %08h expected", c.str(), b, crc_got, crc
            ));
      check_parity(c, b, x);
      k++;
    end
  endfunction

  // Dense sector index of descriptor mask bit b = 16p + i (interface chapter, buffer
  // reservation and slot chains): p * SPP + i, used in the address tag and the scrambler seed.
  static function int unsigned dense(int unsigned b);
    return (b / IDN_SPP_MAX) * SPP + b % IDN_SPP_MAX;
  endfunction

  // After a data mismatch: does the area descramble with the mask bit index 16p+i instead?
  function void diag_index(idn_cmd c, int unsigned b, int unsigned k);
    int unsigned p = b / IDN_SPP_MAX;
    int unsigned i = b % IDN_SPP_MAX;
    int unsigned a = area(c.t);
    byte unsigned x[];
    int unsigned bad = 0;
    x = new[a];
    foreach (x[j]) x[j] = die[c.die].peek(c.block, p, c.page, i * a + j);
    idn_nand_pkg::idn_scrambler::apply(
        x, a, idn_scr_seed(
        IDN_DIE_W'(c.die), IDN_BLOCK_W'(c.block), IDN_PAGE_W'(c.page), IDN_SECT_W'(b)));
    for (int j = 0; j < S; j++) if (x[j] != c.wdata[k*S+j]) bad++;
    if (bad == 0 && b != dense(b))
      idn_env_log::info(name, $sformatf(
                        "%s: sector %0d is scrambled with sector index %0d %s",
                        c.str(),
                        b,
                        b,
                        "(16 * plane + i), not the dense plane * sectors per page + i"
                        ));
  endfunction

  // BCH parity of a descrambled area against the reference encoder of dv/ref (data and
  // address tag as expected, so a data error is not reported twice).
  function void check_parity(idn_cmd c, int unsigned b, const ref byte unsigned x[]);
`ifdef IDN_ENV_HAVE_REF
    byte unsigned data[];
    byte unsigned area[];
    int unsigned bad = 0;
    int first = -1;
    if (bch == null) bch = new(CFG.GF_M, S);
    data = new[S];
    foreach (data[j]) data[j] = x[j];
    bch.encode(data, idn_make_atag(
               IDN_DIE_W'(c.die), IDN_BLOCK_W'(c.block), IDN_PAGE_W'(c.page), IDN_SECT_W'(dense(b))
               ), c.t, area);
    for (int j = S + IDN_META_BYTES; j < area.size(); j++)
    if (x[j] != area[j]) begin
      bad++;
      if (first < 0) first = j - S - IDN_META_BYTES;
    end
    n_parity_checked++;
    if (bad != 0)
      err($sformatf(
          "%s: sector %0d: %0d of %0d parity bytes differ from the reference (first %0d)",
          c.str(),
          b,
          bad,
          area.size() - S - IDN_META_BYTES,
          first
          ));
`else
    n_parity_skipped++;
    if (!parity_notice) begin
      parity_notice = 1;
      $display("IDN-ENV NOTICE: BCH parity on the die is NOT checked: the BCH reference %s",
               "classes are not compiled in (data, address tag and CRC are checked)");
    end
`endif
  endfunction
endclass

// tb_ref_bch: checks the reference classes of idn_ref_pkg against the galois vectors of the
// configuration's field and sector size, and by self-consistency.
// Per vector case: the encoder's area from the case's data and address tag equals the
// case's area bit for bit (data, tag, CRC, parity, pad); the syndromes of rx equal syn;
// decoding rx gives the galois verdict, and when galois decoded it, the area, the error
// count, the error positions and the reversed locator (up to a scalar). Then random
// sectors on a fixed seed at every t of the vectors and random t: up to t errors decode
// to the area, t + 1 errors never give CLEAN or CORRECTED. Also GF table arithmetic
// against shift-and-add, the CRC-32 check value and the scrambler round trip.
// Plusargs: +name=<test> +seed=<n> +cases=<dir> (default dv/tests/cases) +nrand=<n>.
module tb_ref_bch;
  import idn_ref_pkg::*;

  localparam idn_pkg::idn_cfg_t CFG = idn_pkg::`IDN_CFG;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned GF_PAIRS = 2000;

  logic clk;
  int unsigned cycles;
  string name;
  string dir;
  int unsigned seed;
  int unsigned nrand;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle watchdog: the checks advance one cycle per case.
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("IDN-TEST FAIL %s: watchdog after %0d cycles", name, cycles);
      $fatal(1);
    end
  end

  function automatic void fail(string why);
    errors++;
    $display("ERROR %s", why);
    if (errors >= 20) begin
      $display("IDN-TEST FAIL %s: %s (and more)", name, why);
      $fatal(1);
    end
  endfunction

  function automatic void t_values(output int unsigned tv[$]);
    tv.delete();
    if (CFG.GF_M == 15 || CFG.GF_M == 14) tv = '{4, 17, 40, 72};
    else if (CFG.GF_M == 13) tv = '{4, 8};
    else $fatal(1, "tb_ref_bch: no vectors for GF(2^%0d)", CFG.GF_M);
  endfunction

  function automatic bit same_bytes(const ref byte unsigned a[], const ref byte unsigned b[]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[q]) if (a[q] != b[q]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_gf(idn_ref_gf gf);
    for (int unsigned k = 0; k < GF_PAIRS; k++) begin
      int unsigned a;
      int unsigned b;
      a = $urandom() & gf.q1;
      b = $urandom() & gf.q1;
      if (gf.mul(a, b) != gf.mul_slow(a, b)) fail($sformatf("GF mul %h %h", a, b));
      if (a != 0 && gf.mul_slow(a, gf.inv(a)) != 1) fail($sformatf("GF inv %h", a));
    end
    if (gf.pow_slow(2, gf.q1) != 1) fail("alpha^(2^m-1) != 1");
  endfunction

  function automatic void check_crc_scr();
    byte unsigned b[];
    byte unsigned c[];
    string s;
    s = "123456789";
    b = new[s.len()];
    foreach (b[q]) b[q] = s.getc(q);
    // CRC-32 check value of the IEEE 802.3 reflected CRC (zlib crc32 of "123456789")
    if (idn_ref_crc32::calc(b, 0, b.size()) != 32'hCBF4_3926) fail("CRC-32 check value");
    b = new[64];
    foreach (b[q]) b[q] = 8'($urandom());
    c = b;
    idn_ref_scr::apply(c, idn_ref_scr::seed(3, 77, 5, 2));
    if (same_bytes(b, c)) fail("scrambler changes nothing");
    idn_ref_scr::apply(c, idn_ref_scr::seed(3, 77, 5, 2));
    if (!same_bytes(b, c)) fail("scrambler round trip");
    // seed 1: s[31] is 0 for the first 31 bits, then 1
    b = new[4];
    foreach (b[q]) b[q] = 8'h00;
    idn_ref_scr::apply(b, 32'h0000_0001);
    if ({b[0], b[1], b[2], b[3]} != 32'h0000_0001) fail("scrambler first word from seed 1");
  endfunction

  task automatic check_file(idn_ref_sector sec, int unsigned t);
    idn_ref_case cases[$];
    idn_ref_bch  code;
    code = sec.code(t);
    idn_ref_vec_file::read(idn_ref_vec_file::path(dir, CFG.GF_M, CFG.SECTOR_BYTES, t), cases);
    $display("t = %0d: A(t) = %0d, n' = %0d, deg g_t = %0d (%0d minimal polynomials), %0d cases",
             t, code.area_bytes, code.n_st, code.deg_g, code.num_minpoly, cases.size());
    foreach (cases[i]) begin
      idn_ref_case c;
      byte unsigned data[];
      byte unsigned area[];
      byte unsigned corr[];
      int unsigned syn[];
      int unsigned pos[$];
      int unsigned nerr;
      idn_ref_dec_e v;
      idn_pkg::idn_sres_e sr;
      int unsigned cbits;
      c = cases[i];
      @(posedge clk);
      if (c.t != t || c.area.size() != code.area_bytes) begin
        fail($sformatf("t %0d case %0d: t or area size", t, c.id));
        continue;
      end
      data = new[CFG.SECTOR_BYTES];
      foreach (data[q]) data[q] = c.area[q];
      sec.encode(data, c.atag, t, area);
      if (!same_bytes(area, c.area)) begin
        for (int unsigned q = 0; q < area.size(); q++)
        if (area[q] != c.area[q]) begin
          fail($sformatf(
               "t %0d case %0d: encoded byte %0d = %h, vector %h", t, c.id, q, area[q], c.area[q]));
          break;
        end
      end
      // rx = area with errpos flipped
      corr = c.area;
      foreach (c.errpos[l]) idn_ref_bch::flip_bit(corr, code.pos_to_bit(c.errpos[l]));
      if (!same_bytes(corr, c.rx)) fail($sformatf("t %0d case %0d: rx != area ^ errpos", t, c.id));
      code.syndromes(c.rx, syn);
      if (syn.size() != c.syn.size()) fail($sformatf("t %0d case %0d: syn count", t, c.id));
      else
        foreach (syn[k])
        if (syn[k] != c.syn[k]) begin
          fail($sformatf("t %0d case %0d: S_%0d = %h, vector %h", t, c.id, k + 1, syn[k], c.syn[k]
               ));
          break;
        end
      v = code.decode(c.rx, corr, nerr, pos);
      if (c.gal_ok) begin
        if (v != IDN_REF_DEC_OK) fail($sformatf("t %0d case %0d: decode %s", t, c.id, v.name()));
        else if (!same_bytes(corr, c.area)) fail($sformatf("t %0d case %0d: corrected", t, c.id));
        if (nerr != c.gal_n || nerr != c.nerr)
          fail($sformatf("t %0d case %0d: %0d errors, galois %0d", t, c.id, nerr, c.gal_n));
        check_loc(code, c, t);
        check_pos(pos, c, t);
      end else if (v == IDN_REF_DEC_OK) begin
        fail($sformatf("t %0d case %0d: decoded, galois failed", t, c.id));
      end
      sr = sec.decode(c.rx, t, c.atag, corr, cbits);
      if (c.nerr <= t && !(sr == (c.nerr == 0 ? idn_pkg::IDN_SR_CLEAN : idn_pkg::IDN_SR_CORRECTED)
                           && cbits == c.nerr))
        fail($sformatf("t %0d case %0d: sector result %s", t, c.id, sr.name()));
      if (c.nerr > t && (sr == idn_pkg::IDN_SR_CLEAN || sr == idn_pkg::IDN_SR_CORRECTED))
        fail($sformatf("t %0d case %0d: %0d errors delivered %s", t, c.id, c.nerr, sr.name()));
    end
  endtask

  function automatic void check_loc(idn_ref_bch code, idn_ref_case c, int unsigned t);
    int unsigned syn[];
    int unsigned sigma[];
    int unsigned loc[];
    int unsigned len;
    int unsigned scale;
    code.syndromes(c.rx, syn);
    len = code.berlekamp_massey(syn, sigma);
    code.reversed_locator(sigma, len, loc);
    if (loc.size() != c.loc.size()) begin
      fail($sformatf(
           "t %0d case %0d: locator degree %0d, vector %0d", t, c.id, len, c.loc.size() - 1));
      return;
    end
    scale = code.gf.div(c.loc[len], loc[len]);
    foreach (loc[j])
    if (code.gf.mul(loc[j], scale) != c.loc[j]) begin
      fail($sformatf("t %0d case %0d: locator x^%0d", t, c.id, j));
      return;
    end
  endfunction

  function automatic void check_pos(int unsigned pos[$], idn_ref_case c, int unsigned t);
    int unsigned a[$];
    int unsigned b[$];
    a = pos;
    b = c.errpos;
    a.sort();
    b.sort();
    if (a != b) fail($sformatf("t %0d case %0d: error positions", t, c.id));
  endfunction

  // Random sectors: k <= t errors decode to the area; t + 1 errors are never delivered.
  task automatic check_random(idn_ref_sector sec, int unsigned t, int unsigned n);
    idn_ref_bch code;
    code = sec.code(t);
    for (int unsigned r = 0; r < n; r++) begin
      byte unsigned data[];
      byte unsigned area[];
      byte unsigned rx[];
      byte unsigned corr[];
      int unsigned syn[];
      int unsigned k;
      int unsigned cbits;
      bit used[int unsigned];
      logic [31:0] atag;
      idn_pkg::idn_sres_e sr;
      @(posedge clk);
      data = new[CFG.SECTOR_BYTES];
      foreach (data[q]) data[q] = 8'($urandom());
      atag = $urandom();
      sec.encode(data, atag, t, area);
      code.syndromes(area, syn);
      foreach (syn[i]) if (syn[i] != 0) fail($sformatf("t %0d: codeword syndrome %0d", t, i));
      // error counts 1, t, t + 1 and random; positions include the pad bits (j < e)
      case (r % 4)
        0: k = 1;
        1: k = t;
        2: k = t + 1;
        default: k = 1 + $urandom_range(t - 1);
      endcase
      rx = area;
      while (used.size() < k) begin
        int unsigned j;
        j = (used.size() == 0 && code.e_bits > 0) ? $urandom_range(code.e_bits - 1) :
            $urandom_range(code.n_st - 1);
        if (!used.exists(j)) begin
          used[j] = 1'b1;
          idn_ref_bch::flip_bit(rx, code.pos_to_bit(j));
        end
      end
      sr = sec.decode(rx, t, atag, corr, cbits);
      if (k <= t) begin
        if (sr != idn_pkg::IDN_SR_CORRECTED || cbits != k || !same_bytes(corr, area))
          fail($sformatf("random t %0d k %0d: %s cbits %0d", t, k, sr.name(), cbits));
        sr = sec.decode(rx, t, atag ^ 32'h1, corr, cbits);
        if (sr != idn_pkg::IDN_SR_UNC_ATAG)
          fail($sformatf("random t %0d: wrong tag gives %s", t, sr.name()));
      end else if (sr == idn_pkg::IDN_SR_CLEAN || sr == idn_pkg::IDN_SR_CORRECTED) begin
        fail($sformatf("random t %0d: %0d errors delivered %s", t, k, sr.name()));
      end
    end
  endtask

  initial begin
    idn_ref_sector sec;
    int unsigned   tv  [$];
    cycles = 0;
    errors = 0;
    if (!$value$plusargs("name=%s", name)) name = "ref_bch";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    if (!$value$plusargs("nrand=%d", nrand)) nrand = 8;
    void'($urandom(seed));
    sec = new(CFG.GF_M, CFG.SECTOR_BYTES);
    check_gf(sec.gf);
    check_crc_scr();
    t_values(tv);
    foreach (tv[i]) check_file(sec, tv[i]);
    foreach (tv[i]) check_random(sec, tv[i], nrand);
    for (int r = 0; r < 3; r++) check_random(sec, $urandom_range(CFG.T_MAX, CFG.T_MIN), 4);
    if (errors != 0) begin
      $display("IDN-TEST FAIL %s: %0d mismatches", name, errors);
      $fatal(1);
    end
    $display("IDN-TEST PASS %s", name);
    $finish;
  end
endmodule

// idn_ref_sector: the sector area of the on-flash format for one field and sector size.
// A(t) = S + 8 + P(t): data, address tag (little-endian), CRC-32 of data and tag
// (little-endian), BCH parity. Encodes an area from data and tag, and decodes a received
// area into the codec's expected result (idn_sres_e, corrected bits, corrected area) with
// the checks of the specification: locator degree, root count, CRC, address tag. One BCH
// code object per t, built on first use.
class idn_ref_sector;
  idn_ref_gf   gf;
  int unsigned s_bytes;
  idn_ref_bch  codes[int unsigned];

  function new(int unsigned m, int unsigned s_bytes);
    gf = new(m);
    this.s_bytes = s_bytes;
  endfunction

  function idn_ref_bch code(int unsigned t);
    if (!codes.exists(t)) codes[t] = new(gf, s_bytes, t);
    return codes[t];
  endfunction

  function int unsigned area_bytes(int unsigned t);
    return s_bytes + idn_pkg::IDN_META_BYTES + (gf.m * t + 7) / 8;
  endfunction

  static function logic [31:0] get_le32(const ref byte unsigned b[], input int unsigned q);
    return {b[q+3], b[q+2], b[q+1], b[q]};
  endfunction

  static function void put_le32(ref byte unsigned b[], input int unsigned q, input logic [31:0] v);
    for (int k = 0; k < 4; k++) b[q+k] = v[8*k+:8];
  endfunction

  // Message of S + 8 bytes: data, address tag, CRC-32 over both
  function void message(const ref byte unsigned data[], input logic [31:0] atag,
                        output byte unsigned msg[]);
    msg = new[s_bytes + idn_pkg::IDN_META_BYTES];
    for (int unsigned q = 0; q < s_bytes; q++) msg[q] = data[q];
    put_le32(msg, s_bytes, atag);
    put_le32(msg, s_bytes + 4, idn_ref_crc32::calc(msg, 0, s_bytes + 4));
  endfunction

  function void encode(const ref byte unsigned data[], input logic [31:0] atag,
                       input int unsigned t, output byte unsigned area[]);
    byte unsigned msg[];
    idn_ref_bch   c;
    c = code(t);
    message(data, atag, msg);
    c.encode(msg, area);
  endfunction

  // Expected codec result of a received area. corr holds the corrected area for CLEAN and
  // CORRECTED results (the received area otherwise).
  function idn_pkg::idn_sres_e decode(const ref byte unsigned rx[], input int unsigned t,
                                      input logic [31:0] exp_atag, output byte unsigned corr[],
                                      output int unsigned cbits);
    idn_ref_bch   c;
    idn_ref_dec_e v;
    int unsigned  pos[$];
    c = code(t);
    v = c.decode(rx, corr, cbits, pos);
    if (v == IDN_REF_DEC_DEG) return idn_pkg::IDN_SR_UNC_DEG;
    if (v == IDN_REF_DEC_ROOTS) return idn_pkg::IDN_SR_UNC_ROOTS;
    if (idn_ref_crc32::calc(corr, 0, s_bytes + 4) != get_le32(corr, s_bytes + 4))
      return idn_pkg::IDN_SR_UNC_CRC;
    if (get_le32(corr, s_bytes) != exp_atag) return idn_pkg::IDN_SR_UNC_ATAG;
    return (cbits == 0) ? idn_pkg::IDN_SR_CLEAN : idn_pkg::IDN_SR_CORRECTED;
  endfunction
endclass

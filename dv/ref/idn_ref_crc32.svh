// idn_ref_crc32: CRC-32 of a byte string, IEEE 802.3 polynomial in reflected form, initial
// value and final XOR all ones (the value of zlib's crc32). Bit-serial, least significant
// bit of each byte first.
class idn_ref_crc32;
  static function logic [31:0] calc(const ref byte unsigned b[], input int unsigned first,
                                    input int unsigned count);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int unsigned i = first; i < first + count; i++) begin
      c ^= {24'h0, b[i]};
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ idn_pkg::IDN_CRC32_POLY_REFL) : (c >> 1);
    end
    return ~c;
  endfunction
endclass

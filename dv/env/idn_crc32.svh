// idn_crc32: CRC-32 of the sector metadata as the specification defines it: the IEEE 802.3
// polynomial in reflected form (EDB88320h), initial value and final XOR FFFFFFFFh (zlib's
// crc32), bitwise, independent of the design's table.
class idn_crc32;
  static function logic [31:0] calc(const ref byte unsigned d[], input int unsigned off,
                                    input int unsigned n);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < n; i++) begin
      c = c ^ 32'(d[off+i]);
      for (int b = 0; b < 8; b++) c = c[0] ? ((c >> 1) ^ idn_pkg::IDN_CRC32_POLY_REFL) : (c >> 1);
    end
    return ~c;
  endfunction
endclass

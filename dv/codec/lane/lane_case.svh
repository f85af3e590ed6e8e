// lane_case: one reference case of a vector file (galois BCH): the encoded area, the
//   received area and its syndromes.
class lane_case;
  int                  id;
  int                  t;
  int                  nerr;
  bit           [31:0] atag;
  byte unsigned        area [];
  byte unsigned        rx   [];
  int unsigned         syn  [];  // syn[i] = S_(i+1), i < 2t
  string               gal;

  // Reference CRC-32 (reflected EDB88320, init and final XOR all ones), bit by bit.
  static function bit [31:0] crc32(const ref byte unsigned b[], input int n);
    bit [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) begin
      c ^= 32'(b[i]);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return ~c;
  endfunction

  static function bit [31:0] le32(const ref byte unsigned b[], input int at);
    return {b[at+3], b[at+2], b[at+1], b[at]};
  endfunction
endclass

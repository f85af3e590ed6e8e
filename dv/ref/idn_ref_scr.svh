// idn_ref_scr: the sector scrambler of the on-flash format. Bit k of the area (byte k/8,
// bit 7 - k%8) is XORed with output bit k of the Fibonacci LFSR x^32 + x^22 + x^2 + x + 1,
// out = s[31], s <= {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]}, loaded with the sector seed.
// Scrambling and descrambling are the same operation.
class idn_ref_scr;
  static function logic [31:0] seed(int unsigned die, int unsigned block, int unsigned page,
                                    int unsigned sect);
    return idn_pkg::idn_scr_seed(
        idn_pkg::IDN_DIE_W'(die),
        idn_pkg::IDN_BLOCK_W'(block),
        idn_pkg::IDN_PAGE_W'(page),
        idn_pkg::IDN_SECT_W'(sect)
    );
  endfunction

  static function void apply(ref byte unsigned area[], input logic [31:0] seed);
    logic [31:0] s;
    s = seed;
    foreach (area[q]) begin
      for (int b = 7; b >= 0; b--) begin
        area[q][b] = area[q][b] ^ s[31];
        s = {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]};
      end
    end
  endfunction

  // Zero bits of an area (the PHY adapter's count, taken on the scrambled side)
  static function int unsigned zero_count(const ref byte unsigned area[]);
    int unsigned n;
    n = 0;
    foreach (area[q]) n += 8 - $countones(area[q]);
    return n;
  endfunction
endclass

// idn_scrambler: reference model of the sector-area scrambler, written from the on-flash
// format chapter of the specification: bit k of the area (byte k/8, bit 7 - k%8, bit 7
// first) is XORed with output bit k of the Fibonacci LFSR x^32 + x^22 + x^2 + x + 1,
// out = s[31], s <= {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]}, loaded per sector area with
// idn_scr_seed(die, block, page, sector index). Scrambling and descrambling are the same
// operation.
class idn_scrambler;
  // XOR the first n bytes of a with the scrambler sequence of the given seed.
  static function void apply(ref byte unsigned a[], input int unsigned n, input logic [31:0] seed);
    logic [31:0] s;
    byte unsigned m;
    s = seed;
    for (int unsigned i = 0; i < n; i++) begin
      m = 8'h00;
      for (int b = 7; b >= 0; b--) begin
        m[b] = s[31];
        s = {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]};
      end
      a[i] = a[i] ^ m;
    end
  endfunction

  static function logic [31:0] seed(int unsigned die, int unsigned block, int unsigned page,
                                    int unsigned sect);
    return idn_pkg::idn_scr_seed(IDN_DIE_W'(die), IDN_BLOCK_W'(block), IDN_PAGE_W'(page),
                                 IDN_SECT_W'(sect));
  endfunction
endclass

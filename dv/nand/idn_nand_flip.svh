// idn_nand_flip: one injected bit error of a stored page: byte column and bit (7 = first in
// time) of a plane's page. The error is applied when the page is sensed, unless the die's
// read level (the four parameter bytes stored at the read-retry feature address) equals
// clear_level while has_clear is set: a read retry that sets that level reads the bit right.
class idn_nand_flip;
  int unsigned        col;
  int unsigned        bit_idx;
  bit                 has_clear;
  logic        [31:0] clear_level;

  function new(int unsigned col, int unsigned bit_idx, bit has_clear = 1'b0,
               logic [31:0] clear_level = '0);
    this.col         = col;
    this.bit_idx     = bit_idx;
    this.has_clear   = has_clear;
    this.clear_level = clear_level;
  endfunction
endclass

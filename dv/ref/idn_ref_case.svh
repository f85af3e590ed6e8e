// idn_ref_case: one record of a galois vector file (see idn_ref_vec_file).
class idn_ref_case;
  int unsigned id;
  int unsigned t;
  int unsigned nerr;
  logic [31:0] atag;
  byte unsigned area[];  // encoded stored area, byte 0 first, unscrambled
  int unsigned errpos[$];  // positions j flipped in rx
  byte unsigned rx[];  // received area
  int unsigned syn[$];  // S_1 .. S_2t of rx
  int unsigned loc[$];  // reversed locator x^0 .. x^v (nerr <= t only)
  bit gal_ok;  // galois decoded rx
  int gal_n;  // galois error count (-1 on failure)
endclass

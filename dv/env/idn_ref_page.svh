// idn_ref_page: the reference model's view of one page of one plane: per sector whether it
// is erased, programmed with ECC at the page's t, programmed raw, or unknown (a failed
// program or erase), the host data of each programmed sector (raw: the whole area), and
// the bit errors the test injected into each sector area (positions, and the read level
// that clears them).
class idn_ref_page;
  typedef enum int {
    PG_ERASED,
    PG_PROG,
    PG_RAW,
    PG_UNKNOWN
  } state_e;
  typedef struct {
    int unsigned bitpos;     // bit k of the area: byte k/8, bit 7 - k%8
    bit          has_clear;
    logic [31:0] level;
  } flip_t;

  state_e       st   [SPP];
  int unsigned  t;
  byte unsigned d    [SPP] [];
  flip_t        flips[SPP] [$ ];

  function new();
    foreach (st[i]) st[i] = PG_ERASED;
    t = 0;
  endfunction

  function void set_all(state_e s);
    foreach (st[i]) st[i] = s;
  endfunction

  function int unsigned nerr(int unsigned i, logic [31:0] level);
    int unsigned n = 0;
    foreach (flips[i][j]) if (!(flips[i][j].has_clear && flips[i][j].level == level)) n++;
    return n;
  endfunction

  function bit has_pos(int unsigned i, int unsigned k);
    foreach (flips[i][j]) if (flips[i][j].bitpos == k) return 1;
    return 0;
  endfunction

  function void erase();
    set_all(PG_ERASED);
    foreach (flips[i]) flips[i].delete();
    foreach (d[i]) d[i].delete();
  endfunction
endclass

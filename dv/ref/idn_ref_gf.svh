// idn_ref_gf: GF(2^m) arithmetic for the reference model (m = 13, 14 or 15).
// The field is built on the primitive polynomial of idn_pkg for m; an element is an int
// whose bit i is the coefficient of alpha^i. Exponent and logarithm tables; the
// constructor fails when the polynomial is not primitive (alpha of order below 2^m - 1).
class idn_ref_gf;
  int unsigned m;
  int unsigned q1;  // 2^m - 1, the multiplicative order of alpha
  int unsigned poly;  // with the x^m term
  int unsigned exp_tab[];  // alpha^e for e = 0 .. q1 - 1
  int log_tab[];  // log_tab[x] = e with alpha^e = x; log_tab[0] = -1

  function new(int unsigned m);
    int unsigned x;
    this.m = m;
    case (m)
      13: poly = int'(idn_pkg::IDN_GF13_POLY);
      14: poly = int'(idn_pkg::IDN_GF14_POLY);
      15: poly = int'(idn_pkg::IDN_GF15_POLY);
      default: $fatal(1, "idn_ref_gf: no field of degree %0d", m);
    endcase
    poly |= 1 << m;
    q1 = (1 << m) - 1;
    exp_tab = new[q1];
    log_tab = new[q1 + 1];
    foreach (log_tab[i]) log_tab[i] = -1;
    x = 1;
    for (int unsigned e = 0; e < q1; e++) begin
      if (log_tab[x] != -1) $fatal(1, "idn_ref_gf: polynomial %h is not primitive", poly);
      exp_tab[e] = x;
      log_tab[x] = int'(e);
      x = x << 1;
      if (x[m]) x ^= poly;
    end
    if (x != 1) $fatal(1, "idn_ref_gf: alpha^(2^m-1) != 1");
  endfunction

  // alpha^e for any integer e (reduced modulo 2^m - 1)
  function int unsigned alpha(longint e);
    longint r;
    int unsigned idx;
    r = e % longint'(q1);
    if (r < 0) r += longint'(q1);
    idx = 32'(r);
    return exp_tab[idx];
  endfunction

  function int unsigned mul(int unsigned a, int unsigned b);
    if (a == 0 || b == 0) return 0;
    return alpha(longint'(log_tab[a]) + longint'(log_tab[b]));
  endfunction

  function int unsigned inv(int unsigned a);
    if (a == 0) $fatal(1, "idn_ref_gf: inverse of zero");
    return alpha(-longint'(log_tab[a]));
  endfunction

  function int unsigned div(int unsigned a, int unsigned b);
    return mul(a, inv(b));
  endfunction

  // a^k by repeated multiplication (independent of the tables' log arithmetic)
  function int unsigned pow_slow(int unsigned a, int unsigned k);
    int unsigned r;
    r = 1;
    repeat (k) r = mul_slow(r, a);
    return r;
  endfunction

  // Shift-and-add multiplication, used to cross-check the tables
  function int unsigned mul_slow(int unsigned a, int unsigned b);
    int unsigned r;
    int unsigned x;
    r = 0;
    x = a;
    for (int unsigned i = 0; i < m; i++) begin
      if (b[i]) r ^= x;
      x = x << 1;
      if (x[m]) x ^= poly;
    end
    return r;
  endfunction
endclass

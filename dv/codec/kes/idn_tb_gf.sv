// idn_tb_gf: GF(2^m) arithmetic for the codec unit benches (log and antilog tables built
// from the primitive polynomial of the specification; independent of the RTL cells).
class idn_tb_gf;
  int unsigned m;
  int unsigned n;
  int unsigned exp_t[];
  int unsigned log_t[];

  function new(int unsigned m_i);
    int unsigned poly;
    int unsigned x;
    m = m_i;
    n = (1 << m) - 1;
    poly = (1 << m) | int'(idn_codec_pkg::idn_gf_poly(m));
    exp_t = new[n];
    log_t = new[n + 1];
    x = 1;
    for (int unsigned i = 0; i < n; i++) begin
      exp_t[i] = x;
      log_t[x] = i;
      x = x << 1;
      if (x >> m != 0) x = x ^ poly;
    end
  endfunction

  function int unsigned alpha_pow(longint e);
    longint r;
    r = e % n;
    if (r < 0) r += n;
    return exp_t[r];
  endfunction

  function int unsigned mul(int unsigned a, int unsigned b);
    if (a == 0 || b == 0) return 0;
    return exp_t[(log_t[a]+log_t[b])%n];
  endfunction

  // S_i = r(alpha^i) of an error pattern given by its positions, i = 1 .. 2t
  function void syndromes(int unsigned pos[$], int unsigned t, ref int unsigned syn[]);
    syn = new[2 * t];
    foreach (syn[i]) begin
      syn[i] = 0;
      foreach (pos[k]) syn[i] ^= alpha_pow(longint'(i + 1) * pos[k]);
    end
  endfunction

  // p(x) evaluated at alpha^e, p[j] = coefficient of x^j
  function int unsigned eval(int unsigned p[], longint e);
    int unsigned v;
    v = 0;
    foreach (p[j]) v ^= mul(p[j], alpha_pow(e * j));
    return v;
  endfunction

  // Monic prod (x + alpha^pos), coefficient j of x^j
  function void locator(int unsigned pos[$], ref int unsigned p[]);
    int unsigned q[];
    p = new[1];
    p[0] = 1;
    foreach (pos[k]) begin
      q = new[p.size() + 1];
      foreach (q[j]) q[j] = 0;
      foreach (p[j]) begin
        q[j+1] ^= p[j];
        q[j] ^= mul(p[j], alpha_pow(pos[k]));
      end
      p = q;
    end
  endfunction
endclass

// idn_ref_bch: binary BCH code of strength t over GF(2^m), shortened to the stored length
// n' = 8 A(t) of a sector area of S data bytes (specification, interfaces chapter, "BCH
// code"). The generator g_t(x) is the product of the distinct minimal polynomials
// M_1, M_3, ..., M_(2t-1), each built from its cyclotomic coset at construction.
// Encoder: parity = u(x) x^(mt) mod g_t(x) by bit-serial division, stored from x^(mt-1)
// down, then e = 8P(t) - mt zero bits. Decoder: syndromes S_1..S_2t evaluated directly,
// Berlekamp-Massey with inversion over 2t iterations (the textbook form, not the
// inversionless t-iteration one of the hardware), Chien search of sigma(alpha^-j) over
// the n' stored positions only.
class idn_ref_bch;
  localparam int unsigned RW = 2048;  // remainder register width, at least 15 * 127

  idn_ref_gf gf;
  int unsigned s_bytes;  // S
  int unsigned t;
  int unsigned msg_bytes;  // S + 8
  int unsigned k_bits;  // 8 (S + 8)
  int unsigned mt;  // m t
  int unsigned p_bytes;  // P(t)
  int unsigned area_bytes;  // A(t)
  int unsigned n_st;  // n' = 8 A(t)
  int unsigned e_bits;  // pad bits of the last parity byte
  int unsigned deg_g;  // degree of g_t (below mt when two minimal polynomials coincide)
  int unsigned num_minpoly;  // distinct odd minimal polynomials in g_t
  logic [RW-1:0] g;  // g_t(x), bit i = coefficient of x^i

  function new(idn_ref_gf gf, int unsigned s_bytes, int unsigned t);
    bit seen[];
    this.gf = gf;
    this.s_bytes = s_bytes;
    this.t = t;
    msg_bytes = s_bytes + idn_pkg::IDN_META_BYTES;
    k_bits = 8 * msg_bytes;
    mt = gf.m * t;
    p_bytes = (mt + 7) / 8;
    area_bytes = msg_bytes + p_bytes;
    n_st = 8 * area_bytes;
    e_bits = 8 * p_bytes - mt;
    if (n_st > gf.q1) $fatal(1, "idn_ref_bch: n' = %0d exceeds 2^m - 1", n_st);
    if (mt >= RW) $fatal(1, "idn_ref_bch: m t = %0d too large", mt);
    seen = new[gf.q1];
    g = '0;
    g[0] = 1'b1;
    num_minpoly = 0;
    for (int unsigned i = 1; i < 2 * t; i += 2) begin
      if (!seen[i]) begin
        int unsigned coset[$];
        int unsigned c;
        c = i;
        do begin
          coset.push_back(c);
          seen[c] = 1'b1;
          c = (2 * c) % gf.q1;
        end while (c != i);
        g = gf2_mul(g, minpoly(coset));
        num_minpoly++;
      end
    end
    deg_g = 0;
    for (int unsigned i = 0; i < RW; i++) if (g[i]) deg_g = i;
  endfunction

  // prod over the coset of (x + alpha^j); its coefficients must lie in GF(2)
  local function logic [RW-1:0] minpoly(int unsigned coset[$]);
    int unsigned c[];
    logic [RW-1:0] r;
    c = new[coset.size() + 1];
    c[0] = 1;
    foreach (coset[k]) begin
      int unsigned a;
      a = gf.alpha(longint'(coset[k]));
      // c(x) <- c(x) (x + a), degrees k+1 down to 0
      for (int d = k + 1; d >= 1; d--) c[d] = c[d-1] ^ gf.mul(c[d], a);
      c[0] = gf.mul(c[0], a);
    end
    r = '0;
    foreach (c[d]) begin
      if (c[d] > 1) $fatal(1, "idn_ref_bch: minimal polynomial coefficient not binary");
      r[d] = c[d][0];
    end
    return r;
  endfunction

  local function logic [RW-1:0] gf2_mul(logic [RW-1:0] a, logic [RW-1:0] b);
    logic [RW-1:0] r;
    r = '0;
    for (int unsigned i = 0; i < RW; i++) if (b[i]) r ^= a << i;
    return r;
  endfunction

  // Bit k of a byte string in stored order (bit 7 of byte 0 first)
  static function bit get_bit(const ref byte unsigned b[], input int unsigned k);
    return b[k/8][7-(k%8)];
  endfunction

  static function void flip_bit(ref byte unsigned b[], input int unsigned k);
    b[k/8][7-(k%8)] = ~b[k/8][7-(k%8)];
  endfunction

  // Stored bit index of position j (coefficient of x^j of the stored stream)
  function int unsigned pos_to_bit(int unsigned j);
    return n_st - 1 - j;
  endfunction

  // Parity of the first S + 8 bytes of msg: P(t) bytes, pad bits zero.
  function void parity(const ref byte unsigned msg[], output byte unsigned par[]);
    logic [RW-1:0] r;
    logic [RW-1:0] glow;
    logic [RW-1:0] mask;
    bit fb;
    glow = g;
    glow[deg_g] = 1'b0;
    mask = (RW'(1) << deg_g) - RW'(1);
    r = '0;
    // u(x) x^(mt) = (u(x) x^(mt - deg g)) x^(deg g): the message, then mt - deg g zeros
    for (int unsigned k = 0; k < k_bits + (mt - deg_g); k++) begin
      bit b;
      b  = (k < k_bits) ? get_bit(msg, k) : 1'b0;
      fb = b ^ r[deg_g-1];
      r  = (r << 1) & mask;
      if (fb) r ^= glow;
    end
    par = new[p_bytes];
    foreach (par[q]) par[q] = 8'h00;
    for (int unsigned q = 0; q < mt; q++) begin
      // stored parity bit q is the coefficient of x^(mt-1-q)
      if (r[mt-1-q]) par[q/8][7-(q%8)] = 1'b1;
    end
  endfunction

  // Whole area from the message (S + 8 bytes)
  function void encode(const ref byte unsigned msg[], output byte unsigned area[]);
    byte unsigned par[];
    parity(msg, par);
    area = new[area_bytes];
    for (int unsigned q = 0; q < msg_bytes; q++) area[q] = msg[q];
    for (int unsigned q = 0; q < p_bytes; q++) area[msg_bytes+q] = par[q];
  endfunction

  // syn[i] = S_(i+1) = r(alpha^(i+1)), i = 0 .. 2t-1
  function void syndromes(const ref byte unsigned rx[], output int unsigned syn[]);
    syn = new[2 * t];
    foreach (syn[i]) syn[i] = 0;
    for (int unsigned j = 0; j < n_st; j++) begin
      if (get_bit(rx, pos_to_bit(j))) begin
        int unsigned e;
        e = 0;
        for (int unsigned i = 0; i < 2 * t; i++) begin
          e += j;
          if (e >= gf.q1) e -= gf.q1;
          syn[i] ^= gf.exp_tab[e];
        end
      end
    end
  endfunction

  // Berlekamp-Massey with inversion. sigma[0] = 1; returns the linear complexity L.
  function int unsigned berlekamp_massey(const ref int unsigned syn[], output int unsigned sigma[]);
    int unsigned c[];
    int unsigned b[];
    int unsigned tmp[];
    int unsigned len;
    int unsigned shift;
    int unsigned bd;
    int unsigned nc;
    nc = 2 * t + 2;
    c  = new[nc];
    b  = new[nc];
    foreach (c[i]) begin
      c[i] = 0;
      b[i] = 0;
    end
    c[0] = 1;
    b[0] = 1;
    len = 0;
    shift = 1;
    bd = 1;
    for (int unsigned r = 0; r < 2 * t; r++) begin
      int unsigned d;
      d = syn[r];
      for (int unsigned i = 1; i <= len; i++) d ^= gf.mul(c[i], syn[r-i]);
      if (d == 0) begin
        shift++;
      end else begin
        int unsigned coef;
        coef = gf.div(d, bd);
        tmp  = c;
        for (int unsigned i = 0; i + shift < nc; i++) c[i+shift] ^= gf.mul(coef, b[i]);
        if (2 * len <= r) begin
          len = r + 1 - len;
          b = tmp;
          bd = d;
          shift = 1;
        end else begin
          shift++;
        end
      end
    end
    sigma = c;
    return len;
  endfunction

  // Positions j in 0 .. n'-1 with sigma(alpha^-j) = 0
  function void chien(const ref int unsigned sigma[], input int unsigned len,
                      output int unsigned pos[$]);
    pos.delete();
    for (int unsigned j = 0; j < n_st; j++) begin
      int unsigned v;
      v = 0;
      for (int unsigned i = 0; i <= len; i++) begin
        if (sigma[i] != 0) v ^= gf.alpha(longint'(gf.log_tab[sigma[i]]) - longint'(i) * j);
      end
      if (v == 0) pos.push_back(j);
    end
  endfunction

  // Decode a received area. Returns IDN_REF_DEC_OK with corr = rx with the found errors
  // flipped, or the failure reason (corr = rx). nerr = locator degree.
  function idn_ref_dec_e decode(const ref byte unsigned rx[], output byte unsigned corr[],
                                output int unsigned nerr, output int unsigned pos[$]);
    int unsigned syn[];
    int unsigned sigma[];
    bit zero;
    corr = rx;
    pos.delete();
    nerr = 0;
    syndromes(rx, syn);
    zero = 1'b1;
    foreach (syn[i]) if (syn[i] != 0) zero = 1'b0;
    if (zero) return IDN_REF_DEC_OK;
    nerr = berlekamp_massey(syn, sigma);
    if (nerr > t) return IDN_REF_DEC_DEG;
    chien(sigma, nerr, pos);
    if (pos.size() != nerr) return IDN_REF_DEC_ROOTS;
    foreach (pos[l]) flip_bit(corr, pos_to_bit(pos[l]));
    return IDN_REF_DEC_OK;
  endfunction

  // Reversed locator x^v sigma(1/x): coefficient of x^j is sigma_(v-j)
  function void reversed_locator(const ref int unsigned sigma[], input int unsigned len,
                                 output int unsigned loc[]);
    loc = new[len + 1];
    for (int unsigned j = 0; j <= len; j++) loc[j] = sigma[len-j];
  endfunction
endclass

#!/usr/bin/env python3
"""Generate the constant tables of the Chien search and the CRC fold (idn_chien, idn_corr_fold).

For each shipped configuration (field degree m, lane width p, sector size S, t_max) the
script writes rtl/codec/tables/idn_chien_tab_m<m>_p<p>_s<S>_t<t>.sv, one package of the same
name, with:
  IBT[j-1]   inverse basis transformer of locator coefficient j (j = 1..t_max): maps the
             standard-basis coefficient sigma~_j to its coordinates in the power basis
             {alpha^(j k)} of alpha^j, the initial state of the sub-LFSR of M_j.
             Entry bit b*m+k = row b, column k (output bit b depends on input bit k).
  STEP[j-1]  the sub-LFSR of M_j unrolled p steps: multiplication by x^p modulo M_j in the
             power basis of alpha^j (the same row layout).
  EV[q*m+b]  grouped basis transformer of search position q (q = 0..p-1), output bit b:
             a t_max*m-bit mask over the concatenated state, bit (j-1)*m+k set when bit b
             of alpha^(j(k+q)) is set. One entry per output bit, so that the search reads
             the masks as a constant array without assembling them at elaboration.
  CRC_K[r]   CRC-32 register contribution (zero start, no final XOR) of one area-aligned
             p-bit chunk: row r, column 8i+k = value bit k of chunk byte i.
  CRC_ZINV[r]  inverse of the zero-chunk step Z^(p/8): one backward Horner step.
  CRC_F[r]   Z^(S+4-p/8): aligns the backward Horner sum at chunk 0 to the end of the CRC
             region (byte S+3).
The matrices are checked against direct evaluation with the galois package and against
zlib before writing. doc/codec.rst derives them.
Usage: python3 rtl/codec/gen/gen_chien_tables.py [output folder]  (default rtl/codec/tables)
"""
import os
import random
import sys
import zlib

import galois

# Primitive polynomials of the specification (with the x^m term).
POLY = {13: 0x201B, 14: 0x4443, 15: 0x8003}
# (m, p, S, t_max) of the shipped configurations.
TABLES = [(14, 64, 1024, 72), (13, 16, 512, 8), (15, 64, 2048, 72)]
PIECE = 256


class Field:
    def __init__(self, m):
        self.m = m
        self.n = (1 << m) - 1
        self.exp = [0] * self.n
        x = 1
        for i in range(self.n):
            self.exp[i] = x
            x <<= 1
            if x >> m:
                x ^= POLY[m]

    def pow(self, e):
        return self.exp[e % self.n]


def mat_vec(rows, v):
    """rows[b] is an int mask over the input bits; returns the output vector."""
    out = 0
    for b, r in enumerate(rows):
        out |= (bin(r & v).count("1") & 1) << b
    return out


def mat_from_func(f, nin, nout):
    """Rows of the linear map f (given on basis vectors)."""
    cols = [f(1 << k) for k in range(nin)]
    rows = []
    for b in range(nout):
        r = 0
        for k in range(nin):
            if (cols[k] >> b) & 1:
                r |= 1 << k
        rows.append(r)
    return rows


def mat_inv(rows, n):
    """Inverse of an n x n GF(2) matrix given by rows."""
    a = [(rows[i] | (1 << (n + i))) for i in range(n)]
    for c in range(n):
        piv = next(i for i in range(c, n) if (a[i] >> c) & 1)
        a[c], a[piv] = a[piv], a[c]
        for i in range(n):
            if i != c and (a[i] >> c) & 1:
                a[i] ^= a[c]
    return [a[i] >> n for i in range(n)]


def min_poly(gf, m, j):
    """Minimal polynomial of alpha^j as an int (bit i = coefficient of x^i), via galois."""
    g = galois.GF(2**m, irreducible_poly=POLY[m])
    mp = (g.primitive_element**j).minimal_poly()
    val = 0
    for c, d in zip(mp.coeffs[::-1], range(mp.degree + 1)):
        val |= int(c) << d
    return val, mp.degree


def polymulx_mod(v, mp, m):
    v <<= 1
    if (v >> m) & 1:
        v ^= mp
    return v


def chien_tables(m, p, t):
    gf = Field(m)
    ibt, step = [], []
    for j in range(1, t + 1):
        mp, deg = min_poly(gf, m, j)
        assert deg == m, f"M_{j} has degree {deg}: the power basis of alpha^{j} is not a basis"
        # BT_j: coordinates t_k in the basis alpha^(jk) -> standard basis
        bt = mat_from_func(lambda v: _bt_apply(gf, j, v, m), m, m)
        ibt.append(mat_inv(bt, m))

        def xp(v, mp=mp):
            for _ in range(p):
                v = polymulx_mod(v, mp, m)
            return v
        step.append(mat_from_func(xp, m, m))
        # check: BT_j STEP_j IBT_j is multiplication by alpha^(jp)
        for _ in range(8):
            s = random.randrange(1, 1 << m)
            lhs = mat_vec(bt, mat_vec(step[-1], mat_vec(ibt[-1], s)))
            assert lhs == _gmul(gf, s, gf.pow(j * p)), "STEP check"
    ev = []
    for q in range(p):
        for b in range(m):
            mask = 0
            for j in range(1, t + 1):
                for k in range(m):
                    if (gf.pow(j * (k + q)) >> b) & 1:
                        mask |= 1 << ((j - 1) * m + k)
            ev.append(mask)
    return gf, ibt, step, ev


def _gmul(gf, a, b):
    r = 0
    for i in range(gf.m - 1, -1, -1):
        r <<= 1
        if (r >> gf.m) & 1:
            r ^= POLY[gf.m]
        if (b >> i) & 1:
            r ^= a
    return r


def _bt_apply(gf, j, v, m):
    s = 0
    for k in range(m):
        if (v >> k) & 1:
            s ^= gf.pow(j * k)
    return s


def check_chien(gf, ibt, step, ev, m, p, t):
    """Search random locators of known roots with the tables; compare the roots."""
    g = galois.GF(2**m, irreducible_poly=POLY[m])
    for trial in range(3):
        n = {13: 8 * 540, 14: 8 * 1100, 15: 8 * 2200}[m]   # above n' at t_max
        v = random.randint(1, t)
        pos = random.sample(range(n), v)
        # reversed locator prod (x + alpha^pos) (monic), galois polynomial arithmetic
        poly = galois.Poly([1], field=g)
        for e in pos:
            poly *= galois.Poly([1, int(g.primitive_element**e)], field=g)
        coef = [int(c) for c in poly.coeffs[::-1]]  # coef[j] = x^j
        coef += [0] * (t + 1 - len(coef))
        state = [mat_vec(ibt[j - 1], coef[j]) for j in range(1, t + 1)]
        roots = []
        for blk in range((n + p - 1) // p):
            flat = 0
            for j in range(t):
                flat |= state[j] << (j * m)
            for q in range(p):
                val = coef[0]
                for b in range(m):
                    val ^= (bin(flat & ev[q * m + b]).count("1") & 1) << b
                if val == 0 and blk * p + q < n:
                    roots.append(blk * p + q)
            state = [mat_vec(step[j], state[j]) for j in range(t)]
        assert sorted(roots) == sorted(pos), "Chien table check"


def crc_reg_after(data, reg):
    """CRC-32 register (reflected, no final XOR) after data, from register reg (zlib)."""
    return zlib.crc32(bytes(data), reg ^ 0xFFFFFFFF) ^ 0xFFFFFFFF


def crc_tables(p, s):
    pb = p // 8
    k_rows = mat_from_func(
        lambda v: crc_reg_after([(v >> (8 * i)) & 0xFF for i in range(pb)], 0), p, 32)
    z_rows = mat_from_func(lambda v: crc_reg_after([0] * pb, v), 32, 32)
    zinv = mat_inv(z_rows, 32)
    d0 = s + 4 - pb
    f_rows = mat_from_func(lambda v: crc_reg_after([0] * d0, v), 32, 32)
    # check: linear part of the CRC of a sparse error pattern over bytes 0..S+3
    for _ in range(20):
        err = bytearray(s + 4)
        for _ in range(random.randint(1, 6)):
            err[random.randrange(s + 4)] ^= 1 << random.randrange(8)
        base = bytes(random.randrange(256) for _ in range(s + 4))
        want = zlib.crc32(bytes(a ^ b for a, b in zip(base, err))) ^ zlib.crc32(base)
        nchunk = (s + 4 + pb - 1) // pb
        padded = bytes(err) + bytes(nchunk * pb - (s + 4))
        q = 0
        for c in range(nchunk - 1, -1, -1):
            chunk = int.from_bytes(padded[c * pb:(c + 1) * pb], "little")
            q = mat_vec(zinv, q) ^ mat_vec(k_rows, chunk)
        assert mat_vec(f_rows, q) == want, "CRC fold check"
    return k_rows, zinv, f_rows


def hexw(v, w):
    return f"{w}'h{v:0{(w + 3) // 4}x}"


def write(folder, m, p, s, t):
    random.seed(m * 1000 + p)
    gf, ibt, step, ev = chien_tables(m, p, t)
    check_chien(gf, ibt, step, ev, m, p, t)
    k_rows, zinv, f_rows = crc_tables(p, s)
    name = f"idn_chien_tab_m{m}_p{p}_s{s}_t{t}"
    out = []
    out.append(f"// {name}: GENERATED constant tables of the Chien search and the CRC fold,")
    out.append(f"//   GF(2^{m}) with primitive polynomial {POLY[m]:#x}, lane width {p} bits,")
    out.append(f"//   sector {s} bytes, t up to {t}.")
    out.append("// Generated by rtl/codec/gen/gen_chien_tables.py (galois, zlib); do not edit.")
    out.append("// Regenerate: python3 rtl/codec/gen/gen_chien_tables.py rtl/codec/tables")
    out.append("// The generator documents every table; doc/codec.rst derives them.")
    out.append(f"package {name};")
    out.append(f"  localparam int unsigned M = {m};")
    out.append(f"  localparam int unsigned P = {p};")
    out.append(f"  localparam int unsigned S = {s};")
    out.append(f"  localparam int unsigned T = {t};")

    def mm_entry(rows):
        v = 0
        for b, r in enumerate(rows):
            v |= r << (b * m)
        return v

    def arr(decl, vals, w):
        out.append(f"  {decl} = '{{")
        out.append(",\n".join(f"      {hexw(v, w)}" for v in vals))
        out.append("  };")

    out.append("  // inverse basis transformer of coefficient j, entry j-1: bit b*M+k")
    arr(f"localparam logic [{PIECE - 1}:0] IBT[{t}]", [mm_entry(r) for r in ibt], PIECE)
    out.append("  // sub-LFSR of M_j unrolled P steps (x^P mod M_j), entry j-1: bit b*M+k")
    arr(f"localparam logic [{PIECE - 1}:0] STEP[{t}]", [mm_entry(r) for r in step], PIECE)
    out.append("  // grouped basis transformer masks over the concatenated state, entry q*M+b")
    arr(f"localparam logic [{t * m - 1}:0] EV[{len(ev)}]", ev, t * m)
    out.append("  // CRC-32 fold: rows of K (chunk contribution), ZINV (backward step), F (align)")
    arr("localparam logic [63:0] CRC_K[32]", k_rows, 64)
    arr("localparam logic [63:0] CRC_ZINV[32]", zinv, 64)
    arr("localparam logic [63:0] CRC_F[32]", f_rows, 64)
    out.append(f"endpackage : {name}")
    path = os.path.join(folder, name + ".sv")
    with open(path, "w") as fh:
        fh.write("\n".join(out) + "\n")
    print("wrote", path)


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else "rtl/codec/tables"
    os.makedirs(folder, exist_ok=True)
    for m, p, s, t in TABLES:
        write(folder, m, p, s, t)


if __name__ == "__main__":
    main()

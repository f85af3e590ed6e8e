#!/usr/bin/env python3
"""Generate the constant tables of the codec lane (idn_lane_sec, idn_lane_cascade, idn_lane).

For each shipped pair (field degree m, lane width p) the script writes
rtl/codec/tables/idn_lane_tables_m<m>_p<p>.svh with:
  SEC_DEG[i]   degree of the minimal polynomial M_(2i+1) of section i (0-based)
  SEC_TAP[i]   time-domain taps of M_(2i+1): bit j-1 = coefficient of z^-j, j = 1..m
  SEC_H[i]     impulse response of 1/M_(2i+1): bit k = h[k], k = 0..p-1
  SEC_G[i]     state-to-output matrix of the p-bit unrolled IIR section: row r = output bit
               r of the block (sample p-1-r), column l-1 = state bit s_l = x[n-l]
  SYN_BT[j]    basis transformer of syndrome S_(j+1) from the final state of its section
               (the section of the odd part of j+1; squarings merged in)
  CRC_FS/FD    CRC-32 (reflected EDB88320) update over one p-bit block: state / data part
  CRC_4S/4D    the same over 32 bits (four bytes)
The matrices are checked against direct polynomial evaluation and zlib before writing.
Usage: python3 rtl/codec/gen/gen_lane_tables.py [output folder]   (default rtl/codec/tables)
"""
import os
import random
import sys
import zlib

import galois
import numpy as np

# Primitive polynomials of the specification (with the x^m term).
POLY = {13: 0x201B, 14: 0x4443, 15: 0x8003}
# (m, p, number of sections): one table per shipped configuration.
TABLES = [(14, 64, 72), (13, 16, 8), (15, 64, 72)]
CRC_POLY_REFL = 0xEDB88320


def field(m):
    return galois.GF(2**m, irreducible_poly=POLY[m])


def min_poly_taps(gf, m, o):
    """Degree d and coefficient list c[0..d] of M_o(x), c[j] = coefficient of x^(d-j)."""
    mp = (gf.primitive_element**o).minimal_poly()
    d = mp.degree
    coeffs = [int(c) for c in mp.coeffs]   # highest degree first, coeffs[0] = 1
    assert len(coeffs) == d + 1 and coeffs[0] == 1
    return d, coeffs


def iir_matrices(d, c, m, p):
    """Unrolled IIR x[n] = in[n] + sum_j c[j] x[n-j]: returns h (p) and G (p x m)."""
    h = [0] * p
    for k in range(p):   # impulse response from zero state
        v = 1 if k == 0 else 0
        for j in range(1, d + 1):
            if k - j >= 0:
                v ^= c[j] & h[k - j]
        h[k] = v
    g = [[0] * m for _ in range(p)]   # g[k][l-1]: contribution of s_l to sample k
    for l in range(1, m + 1):
        hist = {-q: (1 if q == l else 0) for q in range(1, m + 1)}
        for k in range(p):
            v = 0
            for j in range(1, d + 1):
                v ^= c[j] & hist[k - j]
            hist[k] = v
            g[k][l - 1] = v
    return h, g


def syn_bt(gf, m, d, c, o, i):
    """Matrix (m x m) mapping the final section state (s_l = x[N-l]) to S_i, i = o * 2^k."""
    a = gf.primitive_element
    ai = a**o
    cols = []
    for l in range(1, m + 1):
        val = gf(0)
        if l <= d:
            tv = gf(0)   # T(alpha^o) for the state e_l
            for aa in range(0, d - l + 1):
                tv += gf(c[aa + l]) * ai**(d - 1 - aa)
            val = tv * ai**(-d)
        k = i // o
        cols.append(val**k)
    mat = [[(int(cols[l]) >> r) & 1 for l in range(m)] for r in range(m)]
    return mat


def crc_bits_update(state, bits):
    """Reflected CRC register update, one bit at a time (bits in time order)."""
    for b in bits:
        fb = (state ^ b) & 1
        state >>= 1
        if fb:
            state ^= CRC_POLY_REFL
    return state


def block_bits(vec, w):
    """Time-ordered bits of a w-bit block vector: byte q at [w-1-8q : w-8-8q], LSB first."""
    out = []
    for q in range(w // 8):
        byte = (vec >> (w - 8 - 8 * q)) & 0xFF
        out += [(byte >> b) & 1 for b in range(8)]
    return out


def crc_matrices(w):
    s_mat = [[0] * 32 for _ in range(32)]
    d_mat = [[0] * w for _ in range(32)]
    for j in range(32):
        v = crc_bits_update(1 << j, [0] * w)
        for r in range(32):
            s_mat[r][j] = (v >> r) & 1
    for j in range(w):
        v = crc_bits_update(0, block_bits(1 << j, w))
        for r in range(32):
            d_mat[r][j] = (v >> r) & 1
    return s_mat, d_mat


def mat_apply(mat, vec):
    out = 0
    for r, row in enumerate(mat):
        acc = 0
        for cidx, bit in enumerate(row):
            if bit:
                acc ^= (vec >> cidx) & 1
        out |= acc << r
    return out


def check_sections(gf, m, p, secs, bts, nsec):
    """Run the unrolled sections on random words; compare syndromes with r(alpha^i)."""
    rng = random.Random(1)
    a = gf.primitive_element
    for _ in range(3):
        nblk = rng.randint(2, 6)
        bits = [rng.randint(0, 1) for _ in range(nblk * p)]
        r_poly = galois.Poly(bits, field=gf)   # bits[0] is the highest coefficient
        for i in range(nsec):
            d, c, h, g = secs[i]
            state = 0   # s_l = bit l-1
            for b in range(nblk):
                blk = bits[b * p:(b + 1) * p]
                outs = []
                for k in range(p):
                    v = 0
                    for j in range(k + 1):
                        v ^= h[k - j] & blk[j]
                    for l in range(m):
                        v ^= g[k][l] & ((state >> l) & 1)
                    outs.append(v)
                state = 0
                for l in range(1, m + 1):
                    state |= outs[p - l] << (l - 1)
            for si in range(2 * nsec):
                o = si + 1
                while o % 2 == 0:
                    o //= 2
                if (o + 1) // 2 - 1 != i:
                    continue
                want = int(r_poly(a**(si + 1)))
                got = mat_apply(bts[si], state)
                assert want == got, (i, si, want, got)


def check_crc(w, s_mat, d_mat):
    rng = random.Random(2)
    for _ in range(4):
        nb = rng.randint(1, 5)
        data = bytes(rng.randint(0, 255) for _ in range(nb * w // 8))
        st = 0xFFFFFFFF
        for q in range(nb):
            vec = int.from_bytes(data[q * w // 8:(q + 1) * w // 8], "big")
            st = mat_apply(s_mat, st) ^ mat_apply(d_mat, vec)
        assert (st ^ 0xFFFFFFFF) == zlib.crc32(data)


def hexrow(bits):
    """Bit list (index 0 = LSB) as a hex literal of len(bits) bits."""
    v = 0
    for k, b in enumerate(bits):
        v |= b << k
    nd = (len(bits) + 3) // 4
    return "%d'h%0*x" % (len(bits), nd, v)


def flat(mat):
    """Row-major matrix (row r, column c) as one bit list, row r at [r*cols + c]."""
    out = []
    for row in mat:
        out += row
    return out


CHUNK = 256   # bits per hex literal line (64 digits), keeps lines within 100 columns


def emit_array(f, name, kind, elems, comment):
    """One localparam: packed array, element idx = one matrix, long ones split in lines."""
    f.write("// %s\n" % comment)
    f.write("localparam logic [%d:0][%d:0] %s = {\n" % (len(elems) - 1, len(elems[0]) - 1, name))
    for idx in range(len(elems) - 1, -1, -1):
        sep = "," if idx else ""
        bits = elems[idx]
        if len(bits) <= CHUNK:
            f.write("  %s%s  // %s %d\n" % (hexrow(bits), sep, kind, idx))
            continue
        f.write("  // %s %d\n" % (kind, idx))
        f.write("  {\n")
        tops = list(range(0, len(bits), CHUNK))[::-1]
        for n, lo in enumerate(tops):
            csep = "," if n < len(tops) - 1 else ""
            f.write("    %s%s\n" % (hexrow(bits[lo:lo + CHUNK]), csep))
        f.write("  }%s\n" % sep)
    f.write("};\n")


def write_table(outdir, m, p, nsec):
    gf = field(m)
    secs = []
    for i in range(nsec):
        d, c = min_poly_taps(gf, m, 2 * i + 1)
        c = c + [0] * (m + 1 - len(c))
        h, g = iir_matrices(d, c, m, p)
        secs.append((d, c, h, g))
    bts = []
    for si in range(2 * nsec):
        o = si + 1
        while o % 2 == 0:
            o //= 2
        d, c, _, _ = secs[(o + 1) // 2 - 1]
        bts.append(syn_bt(gf, m, d, c, o, si + 1))
    check_sections(gf, m, p, secs, bts, nsec)
    crc_fs, crc_fd = crc_matrices(p)
    crc_4s, crc_4d = crc_matrices(32)
    check_crc(p, crc_fs, crc_fd)
    check_crc(32, crc_4s, crc_4d)
    pre = "LT_M%d_P%d_" % (m, p)
    path = os.path.join(outdir, "idn_lane_tables_m%d_p%d.svh" % (m, p))
    with open(path, "w") as f:
        f.write("// idn_lane_tables_m%d_p%d.svh: GENERATED constant tables of the codec lane,\n"
                % (m, p))
        f.write("//   GF(2^%d) with primitive polynomial %s, lane width %d bits, %d sections.\n"
                % (m, hex(POLY[m]), p, nsec))
        f.write("// Generated by rtl/codec/gen/gen_lane_tables.py (galois, numpy); do not edit.\n")
        f.write("// Regenerate: python3 rtl/codec/gen/gen_lane_tables.py rtl/codec/tables\n")
        f.write("// The generator documents every table; doc/codec_lane.rst derives them.\n")
        f.write("// Included inside package idn_lane_tab_pkg.\n")
        f.write("localparam int unsigned %sM = %d;\n" % (pre, m))
        f.write("localparam int unsigned %sP = %d;\n" % (pre, p))
        f.write("localparam int unsigned %sNSEC = %d;\n" % (pre, nsec))
        degs = [[(s[0] >> b) & 1 for b in range(4)] for s in secs]
        emit_array(f, pre + "SEC_DEG", "section", degs, "degree of M_(2i+1)")
        taps = [[s[1][j] for j in range(1, m + 1)] for s in secs]
        emit_array(f, pre + "SEC_TAP", "section", taps,
                   "taps of M_(2i+1): bit j-1 = coefficient of z^-j")
        emit_array(f, pre + "SEC_H", "section", [s[2] for s in secs],
                   "impulse response of 1/M_(2i+1): bit k = h[k]")
        gm = []
        for s in secs:   # row r = output bit r = sample p-1-r
            gm.append(flat([s[3][p - 1 - r] for r in range(p)]))
        emit_array(f, pre + "SEC_G", "section", gm,
                   "state to output block: bit r*M + l-1 = s_l into output bit r")
        emit_array(f, pre + "SYN_BT", "syndrome index i-1 of S_i", [flat(b) for b in bts],
                   "final state to S_(j+1): bit r*M + l-1 = s_l into syndrome bit r")
        emit_array(f, pre + "CRC_FS", "matrix", [flat(crc_fs)],
                   "CRC-32 over one block, state part: bit r*32 + c")
        emit_array(f, pre + "CRC_FD", "matrix", [flat(crc_fd)],
                   "CRC-32 over one block, data part: bit r*P + c")
        emit_array(f, pre + "CRC_4S", "matrix", [flat(crc_4s)],
                   "CRC-32 over four bytes, state part: bit r*32 + c")
        emit_array(f, pre + "CRC_4D", "matrix", [flat(crc_4d)],
                   "CRC-32 over four bytes, data part: bit r*32 + c")
    # Depth report (XOR2 levels of the widest output bit of each matrix kind).
    def depth(n):
        return int(np.ceil(np.log2(max(n, 1))))
    wid_iir = max(sum(s[2][:k + 1]) + sum(s[3][k]) for s in secs for k in range(p))
    wid_fir = max(sum(s[1][1:]) + 1 for s in secs)
    wid_bt = max(sum(row) for b in bts for row in b)
    wid_crc = max(sum(crc_fs[r]) + sum(crc_fd[r]) for r in range(32))
    print("%s: IIR widest %d inputs (%d levels), FIR section %d (%d), BT %d (%d), CRC %d (%d)"
          % (path, wid_iir, depth(wid_iir), wid_fir, depth(wid_fir), wid_bt, depth(wid_bt),
             wid_crc, depth(wid_crc)))
    print("  degrees below m: %s" % [(2 * i + 1, s[0]) for i, s in enumerate(secs) if s[0] != m])


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else os.path.join("rtl", "codec", "tables")
    for m, p, nsec in TABLES:
        write_table(outdir, m, p, nsec)


if __name__ == "__main__":
    main()

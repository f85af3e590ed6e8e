#!/usr/bin/env python3
"""Fixed-seed BCH reference vectors for the codec tests, from the galois package.

Writes dv/tests/cases/bch_m<m>_s<S>_t<t>.txt for every shipped (field, sector size, t).
The code is the BCH code of designed distance 2t+1 over GF(2^m) built on the
specification's primitive polynomial, length n = 2^m - 1, shortened. The message is the
first S + 8 bytes of the sector area (data, address tag little-endian, CRC-32 of data and
address tag little-endian), bit 7 of byte 0 first. The parity is u(x) x^(mt) mod g_t(x) in
m*t bits (specification, chapter Interfaces, section BCH code). When deg g_t = m*t - D is
below m*t (GF(2^14), t >= 65: M_129 has degree 7), galois encodes u(x) x^D, whose parity
is the same remainder; the top D parity bits are then zero. In GF(2^15) every M_j up to
t = 72 has degree 15 (the field's only proper subfields above GF(2), GF(2^3) and GF(2^5),
hold no alpha^j with j below 1057), so D = 0. The stored area ends with the
e = 8P(t) - mt zero pad bits. Record format: see the codec contract (one record per case):
  case, atag, area, errpos, rx, syn, loc, gal, end; lines starting with '#' are comments.
Usage: python3 dv/codec/gen_vectors.py dv/tests/cases
"""
import os
import random
import sys
import zlib

import galois

POLY = {13: 0x201B, 14: 0x4443, 15: 0x8003}
# (m, sector bytes, lane width, t values)
SETS = [(14, 1024, 64, [4, 17, 40, 72]), (13, 512, 16, [4, 8]),
        (15, 2048, 64, [4, 17, 40, 72])]
_FIELDS = {}


def field(m):
    if m not in _FIELDS:
        _FIELDS[m] = galois.GF(2**m, irreducible_poly=POLY[m])
    return _FIELDS[m]


def to_bits(data):
    return [(byte >> (7 - b)) & 1 for byte in data for b in range(8)]


def to_bytes(bits):
    out = bytearray()
    for q in range(0, len(bits), 8):
        v = 0
        for b in bits[q:q + 8]:
            v = (v << 1) | int(b)
        out.append(v)
    return bytes(out)


class Code:
    def __init__(self, m, sbytes, t):
        self.m, self.s, self.t = m, sbytes, t
        self.gf = field(m)
        self.n = 2**m - 1
        self.bch = galois.BCH(self.n, d=2 * t + 1, extension_field=self.gf)
        self.kmsg = 8 * (sbytes + 8)
        self.pbytes = (m * t + 7) // 8
        self.area = sbytes + 8 + self.pbytes
        self.nst = 8 * self.area
        self.deficit = m * t - (self.n - self.bch.k)
        assert self.deficit >= 0

    def encode(self, data, atag):
        meta = atag.to_bytes(4, "little")
        crc = zlib.crc32(data + meta)
        msg = to_bits(data + meta + crc.to_bytes(4, "little"))
        cw = self.bch.encode(galois.GF2(msg + [0] * self.deficit))
        par = [int(b) for b in cw[self.kmsg:]]
        assert len(par) == self.m * self.t and not any(par[:self.deficit])
        stored = msg + par + [0] * (self.nst - self.kmsg - len(par))
        return to_bytes(stored)

    def syndromes(self, bits):
        a = self.gf.primitive_element
        r = galois.Poly(bits, field=self.gf)
        return [int(r(a**i)) for i in range(1, 2 * self.t + 1)]

    def locator(self, pos):
        a = self.gf.primitive_element
        loc = galois.Poly([1], field=self.gf)
        for j in pos:
            loc = loc * galois.Poly([1, int(a**j)], field=self.gf)
        return [int(c) for c in loc.coeffs[::-1]]   # x^0 first


def make_case(code, rng, cid, kind):
    t, nst = code.t, code.nst
    data = bytes(rng.randrange(256) for _ in range(code.s))
    atag = rng.randrange(1 << 32)
    area = code.encode(data, atag)
    par_bits = 8 * code.pbytes   # positions 0 .. par_bits-1 are parity and pad
    lane_w = code.lane_w
    z = (lane_w - nst % lane_w) % lane_w
    first_blk = (nst - (lane_w - z), nst)   # positions of the partial first block
    if kind == "none":
        pos = []
    elif kind == "one":
        pos = [rng.randrange(nst)]
    elif kind == "some":
        pos = rng.sample(range(nst), max(1, t // 2))
    elif kind == "t":
        pos = rng.sample(range(nst), t)
    elif kind == "t_ends":
        pos = [0, nst - 1] + rng.sample(range(1, nst - 1), t - 2)
    elif kind == "t1":
        pos = rng.sample(range(nst), t + 1)
    elif kind == "parity":
        pos = rng.sample(range(par_bits), t)
    elif kind == "last_blk":
        pos = rng.sample(range(lane_w), min(t, lane_w))
    elif kind == "first_blk":
        pos = rng.sample(range(*first_blk), min(t, first_blk[1] - first_blk[0]))
    elif kind == "pad_t1":
        e = par_bits - code.m * t
        base = list(range(e)) if e else [0]
        pos = base + rng.sample(range(len(base), nst), t + 1 - len(base))
    else:
        raise ValueError(kind)
    pos = sorted(set(pos), reverse=True)
    bits = to_bits(area)
    for j in pos:
        bits[nst - 1 - j] ^= 1
    rx = to_bytes(bits)
    syn = code.syndromes(bits)
    dec, nerr = code.bch.decode(galois.GF2(bits), output="codeword", errors=True)
    ok = int(nerr) >= 0
    if len(pos) <= t:
        assert ok and int(nerr) == len(pos) and to_bytes([int(b) for b in dec]) == area
    lines = ["case %d t %d nerr %d" % (cid, t, len(pos)),
             "atag %08x" % atag,
             "area " + area.hex(),
             "errpos " + " ".join(str(j) for j in pos),
             "rx " + rx.hex(),
             "syn " + " ".join("%04x" % s for s in syn),
             "loc " + (" ".join("%04x" % c for c in code.locator(pos)) if len(pos) <= t else ""),
             "gal %s %d" % ("ok" if ok else "fail", int(nerr)),
             "end"]
    return "\n".join(l.rstrip() for l in lines) + "\n"


KINDS = ["none", "one", "some", "t", "t_ends", "t1", "t1", "parity", "last_blk", "first_blk",
         "pad_t1"]


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else os.path.join("dv", "tests", "cases")
    os.makedirs(outdir, exist_ok=True)
    for m, sbytes, lane_w, ts in SETS:
        for t in ts:
            code = Code(m, sbytes, t)
            code.lane_w = lane_w
            rng = random.Random(1000003 * m + 1009 * sbytes + t)
            name = "bch_m%d_s%d_t%d.txt" % (m, sbytes, t)
            with open(os.path.join(outdir, name), "w") as f:
                f.write("# GENERATED by dv/codec/gen_vectors.py (galois %s); do not edit.\n"
                        % galois.__version__)
                f.write("# Regenerate: python3 dv/codec/gen_vectors.py dv/tests/cases\n")
                f.write("# GF(2^%d) primitive polynomial %s, S = %d, t = %d, A(t) = %d bytes,"
                        " n' = %d, deg g_t = %d\n" % (m, hex(POLY[m]), sbytes, t, code.area,
                                                     code.nst, code.n - code.bch.k))
                for cid, kind in enumerate(KINDS):
                    f.write(make_case(code, rng, cid, kind))
            print("wrote", name)


if __name__ == "__main__":
    main()

// idn_ref_pkg: reference classes of the on-flash sector format and the BCH code, written
// from the specification (interfaces chapter: "On-flash format", "BCH code") and checked
// against the galois vectors. Used by the codec bench and the top-level environment.
//
// Public API (byte strings are `byte unsigned []`, byte 0 first, in stored order):
//   idn_ref_gf gf = new(m);                 GF(2^m), m = 13/14/15, idn_pkg polynomials
//     gf.mul(a,b) gf.inv(a) gf.div(a,b) gf.alpha(e) gf.q1 gf.exp_tab[] gf.log_tab[]
//   idn_ref_bch c = new(gf, S, t);          the code of strength t for S-byte sectors
//     c.area_bytes c.n_st c.mt c.p_bytes c.e_bits c.deg_g c.g
//     c.parity(msg, par)                    msg = S + 8 bytes -> P(t) bytes
//     c.encode(msg, area)                   msg -> A(t)-byte area
//     c.syndromes(rx, syn)                  syn[i] = S_(i+1), i < 2t
//     c.decode(rx, corr, nerr, pos) -> idn_ref_dec_e (OK, DEG, ROOTS); pos = positions j
//     c.pos_to_bit(j)                       stored bit index n' - 1 - j of position j
//     idn_ref_bch::get_bit(b, k) / flip_bit(b, k)   stored bit k (byte k/8, bit 7 - k%8)
//   idn_ref_crc32::calc(b, first, count)    zlib crc32 of b[first +: count]
//   idn_ref_scr::seed(die, block, page, sect), ::apply(area, seed), ::zero_count(area)
//   idn_ref_sector sec = new(m, S);         sector areas, one code per t (cached)
//     sec.area_bytes(t) sec.code(t) sec.message(data, atag, msg)
//     sec.encode(data, atag, t, area)
//     sec.decode(rx, t, exp_atag, corr, cbits) -> idn_pkg::idn_sres_e (never ERASED)
//   idn_ref_vec_file::read(fname, cases)    cases: queue of idn_ref_case
//     idn_ref_vec_file::path(dir, m, S, t)  "<dir>/bch_m<m>_s<S>_t<t>.txt"
package idn_ref_pkg;

  typedef enum int {
    IDN_REF_DEC_OK,    // clean, or errors found and corrected
    IDN_REF_DEC_DEG,   // locator degree above t
    IDN_REF_DEC_ROOTS  // root count among the n' positions differs from the degree
  } idn_ref_dec_e;

  `include "idn_ref_gf.svh"
  `include "idn_ref_crc32.svh"
  `include "idn_ref_scr.svh"
  `include "idn_ref_bch.svh"
  `include "idn_ref_sector.svh"
  `include "idn_ref_case.svh"
  `include "idn_ref_vec_file.svh"

endpackage

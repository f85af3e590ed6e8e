Codec test plan
===============

The codec is checked by two benches, both written from the interface chapter (sections
"On-flash format", "BCH code", "Buffer client port" and "Unit ports") and never from the
RTL: a test of the reference classes against the galois vectors, and the whole-codec bench
around ``idn_codec``. Expected values come from the galois vectors in ``dv/tests/cases``
or from the reference classes of ``dv/ref``, which the first test checks against them.

Reference classes (``dv/ref``)
------------------------------

``idn_ref_pkg`` holds one class per file; its public API is listed at the top of the
package.

* ``idn_ref_gf``: GF(2^m) exponent and logarithm tables on the primitive polynomials of
  ``idn_pkg``; the constructor fails when alpha has an order below ``2^m - 1``.
* ``idn_ref_bch``: the code of strength ``t`` for one sector size. ``g_t(x)`` is the
  product of the distinct minimal polynomials ``M_1, M_3, ..., M_(2t-1)``, each built from
  its cyclotomic coset (the coefficients are checked to be binary). The parity is
  ``u(x) x^(mt) mod g_t(x)`` by bit-serial division, stored from ``x^(mt-1)`` down, then
  the ``e`` pad bits. Decoding: syndromes ``S_1 .. S_2t`` evaluated directly (odd and even
  alike), the textbook Berlekamp-Massey algorithm with inversion over ``2t`` iterations
  (not the inversionless ``t``-iteration form of the design), and a Chien search of
  ``sigma(alpha^-j)`` over the ``n'`` stored positions only. A degree above ``t`` or a
  root count that differs from the degree is a failure.
* ``idn_ref_crc32`` (bit-serial, reflected), ``idn_ref_scr`` (scrambler, seed from
  ``idn_scr_seed``, zero-bit count), ``idn_ref_sector`` (area layout, encode, and the
  expected ``idn_sres_e`` with the degree, root, CRC and address-tag checks),
  ``idn_ref_vec_file`` and ``idn_ref_case`` (vector file reader).

Test ``ref_bch_dc`` / ``ref_bch_boot`` (``tb_ref_bch``): for every case of every vector
file of the configuration's field, the reference encoder's area from the case's data and
tag equals the galois area bit for bit (tag, CRC, parity and pad bits included); ``rx`` is
the area with the listed positions flipped; the syndromes equal the galois ones; decoding
gives the galois verdict, and where galois decoded, the same area, error count, positions
and reversed locator (up to a nonzero scalar). Then random sectors at every vector ``t``
and at random ``t``: a codeword has zero syndromes, ``1``, ``t`` and random error counts
(one error in the pad bits) decode to the area, a wrong expected tag gives ``UNC_ATAG``,
``t + 1`` errors never give ``CLEAN`` or ``CORRECTED``. GF multiplication and inversion are
cross-checked against shift-and-add, the CRC against the check value ``CBF43926h`` of
"123456789", the scrambler by round trip and by its first word from seed 1.

Whole-codec bench (``dv/codec/bench``)
--------------------------------------

Models: a buffer with the ``NUM_LANES + 1`` client ports (random grant per port and cycle,
writes applied at the grant, read data a fixed 2 cycles after the grant, in request order,
word ``w`` holding bytes ``w*AXI_DW/8 ..`` of the area with byte 0 in the low bits); one
decode-job driver per channel port and an encode-job driver (valid held until ready,
random gaps); a sink for the sector results and encode done with random ready. Slots are
preloaded with the received area (decode) or with the data and random spare bytes
(encode), zero bytes to the end of the area's last word and random words after it.
Concurrent assertions check the valid/ready rule on every codec output (buffer requests,
sector results, encode done) and that no valid is unknown out of reset. Every test has a
cycle watchdog (``+max_cycles``, default 2,000,000) and a limit on each wait for results.

The scoreboard checks, per job:

* up to ``t`` errors with the expected tag: ``CLEAN`` (no error) or ``CORRECTED`` with
  ``cbits`` equal to the injected count, and the slot holds the whole area (data, tag, CRC,
  parity, pad bits) with zero bytes to the end of its last word;
* every other decode job (a wrong expected address tag, ``t + 1`` or more errors, a case
  galois failed, a stored CRC field that does not match its data): exactly the verdict of
  the reference decoder of ``dv/ref`` on the received area (``UNC_ATAG``, ``UNC_DEG``,
  ``UNC_ROOTS``, or ``UNC_CRC`` when the BCH decode succeeds and the CRC rejects it), so
  never ``CLEAN`` or ``CORRECTED``; ``cbits`` is not checked then;
* every uncorrectable result (any ``UNC_*`` code): the slot holds the received area as it
  was loaded, bit for bit, with zero bytes to the end of its last word (nothing of a
  failed correction is written back);
* zero count at or below ``ERASED_THRESH`` (including equal to it): ``ERASED``, and no lane
  reads the slot and nothing writes it; a zero count of ``ERASED_THRESH + 1`` is decoded;
* raw decode job: ``CLEAN`` with no corrected bit, slot unchanged;
* encode: data unchanged, tag, CRC and parity equal to the reference area bit for bit,
  zero bytes to the end of the last word;
* every job: the slot words after the area's last word unchanged; no buffer write to a
  slot that holds no job (before its acceptance or after its result), except late writes
  of an aborted job;
* tag and sector index of every result; no result for a slot without a job; no result of
  an aborted tag whose valid rose more than one cycle after the abort.

A decode job whose stored CRC field does not match (one bit of the data or of the CRC
field flipped before the BCH encoding, then ``0 .. t`` errors) stands for a miscorrection:
the BCH decoder finds a codeword and only the CRC check can reject it. Sectors with
``t + 1`` random errors almost never miscorrect in these shortened codes (none of the
galois cases does), so these jobs are what exercises that check.

=======================  =========================================================
Test (dc, boot)          What it does
=======================  =========================================================
``codec_vectors``        every galois case decoded and encoded, one at a time, and
                         CRC-mismatch sectors with 0, 1, t/2 and t errors at every
                         vector ``t``; then all cases back-to-back with ``t`` changing
                         every sector, on every channel port, with back-pressure
``codec_random``         random mix (encode, erased, raw, wrong tag, CRC mismatch,
                         errors in the last block and in the partial first block,
                         0/1/t/2/t/t+1/random errors, zero count one above the
                         threshold) at random ``t``, back-pressure on grants and both
                         outputs; two seeds (``codec_random``, ``codec_random_s2``)
``codec_tswitch``        back-to-back sectors alternating ``T_MAX`` and ``T_MIN`` on
                         every port, then random ``t``, ``t`` errors each, every eighth
                         ``t + 1``
``codec_abort``          three tags aborted while their jobs are in the codec, other
                         tags' traffic completes; the tag is reused afterwards
``codec_reset``          reset in the middle of random traffic, twice; a new batch
                         completes afterwards
``codec_reset_offer``    jobs held valid through a reset (a raw, an erased and one
                         decoded job per channel port, two encode jobs): no ready
                         while the reset is applied (codec chapter, Dispatch), then
                         each completes and checks; four resets of 4 to 20 cycles in
                         random traffic
``codec_latency``        latency figures (below)
``codec_tput``           lane throughput figure (below)
``codec_unc_roots``      ``t + 1`` errors that fail only at the root count: random
                         patterns drawn until the reference decoder gives a locator
                         of degree at most ``t`` with at least one root among the
                         ``n'`` positions and a root count that differs from the
                         degree (``UNC_ROOTS``); three per vector ``t`` one at a time
                         (the third with at least two roots), the slot checked bit
                         for bit at the result and again once the codec is idle; then
                         four per vector ``t`` back-to-back, each between two sectors
                         of the same ``t`` with ``t`` errors, with back-pressure
``codec_ooo``            bursts of one ``T_MAX`` sector with ``T_MAX`` errors followed
                         at once by ``2 NUM_LANES + 2`` ``T_MIN`` sectors (``T_MIN``,
                         1, ``T_MIN/2`` and no errors, a root-failure pattern) and one
                         at a random ``t``, each with its own tag and sector index;
                         six bursts without and six with back-pressure. With more
                         than one solver, sectors with errors must overtake an earlier
                         ``T_MAX`` sector (result first) at least once per burst
``codec_switch``         lane job switches (lane probe on the job queue and the unit
                         stream): the read latency ``L0`` of a lone sector; (a) one
                         sector arriving at every offset from ``L0`` plus three words
                         of units down to none before the ends of all lanes: first
                         unit at ``max(e + 1, p + L0)``, no gap at offsets of at
                         least ``L0 - 1``; (b) one lane 1 to 4 cycles from its end,
                         the others half a sector from theirs: no gap; (c) one lane 1
                         to 4 cycles from the end of its only sector, every other lane
                         streaming one sector with one queued: no gap (it would go
                         to a lane with a queued job; the lane keeps two job entries,
                         so (c) fails, a listed known issue); (b) and (c) with more
                         than one lane
=======================  =========================================================

Measurements, in cycles, printed as ``IDN-MEAS`` lines. Cycle ``c`` is the clock period
that starts at rising edge ``c``.

* latency: from the cycle in which the last buffer read response of the sector is valid
  on its lane port (the last codeword beat delivered to the lane) to the first cycle in
  which its sector result is valid, one sector alone in the codec, no back-pressure. A
  result registered at the edge that takes the response counts 1. ``t = T_MAX`` with
  ``T_MAX`` errors (every such galois case and four random sectors; target 400 cycles,
  560 in datacenter_2k) and a clean sector at every vector ``t`` (target 24 cycles). The
  maxima are printed. The targets are the acceptance measurements of the datacenter and
  datacenter_2k configurations and are checked in those two; the boot figures (``t = 8``)
  are printed.
* throughput: 40 sectors per lane, spread over every channel port, ``t = 40`` with 20
  errors each (boot: ``t = 8`` with 4; plusargs ``+t`` and ``+nerr`` select others), no
  back-pressure; the first sectors (up to the
  buffer size) are queued before the first is offered and the others as soon as a result
  frees a slot, so the jobs arrive back-to-back for the whole run. ``B = ceil(n'/p) p``
  bits per sector (the stored stream with its leading pad bits, as the lane consumes it:
  8,832 bits datacenter, 4,272 boot). Two rates, in bits per cycle per lane:

  - the read rate of each lane port: ``(N - 1) B`` over the cycles from the response of
    the last area word of the first sector that lane read to that of its last, ``N`` the
    sectors it read;
  - the result rate: ``B`` divided by ``NUM_LANES`` times the least-squares slope of the
    result valid cycles of all sectors against their order of completion. The fit
    averages out the latency differences between sectors, while a back half slower than
    the lanes shows as a lag that grows with every sector (the lanes stall only once the
    queues between them and the back half are full, which a run of this length need not
    reach).

  The figure is the smallest of the read rates and the result rate, printed to 0.01 and
  compared at that resolution with the target ``LANE_W`` (64 datacenter and datacenter_2k,
  16 boot), in every configuration.

A figure that misses its target fails its test, which stays in the list and is named in
the known-issues list with the measured figure.

2 KiB sectors over GF(2^15) (datacenter_2k)
-------------------------------------------

The configuration ``DATACENTER_2K`` (``IDN_CFG_DATACENTER_2K``: eight 64-bit lanes, five
solvers, 2 KiB sectors, ``t`` 4..72) runs the same benches with the galois vectors
``bch_m15_s2048_t<t>.txt`` at ``t = 4, 17, 40, 72``:

* lane bench (``lane_2k_t4``, ``_t17``, ``_t40``, ``_t72``, ``lane_2k_mix``,
  ``lane_2k_rate_t40``, ``lane_2k_rate_t72``, ``lane_2k_reset``): encoder output (tag,
  CRC, parity) and syndromes of every vector case bit for bit, rates of ``ceil(A(t)/8)``
  decode and 257 encode cycles per sector;
* solver bench (``kes_2k``, ``kes_bp_2k``) and Chien bench (``chien_2k``,
  ``chien_bp_2k``): every vector case and random locators, with back-pressure;
* codec bench: ``codec_vectors_2k``, ``codec_random_2k``, ``codec_tswitch_2k``,
  ``codec_abort_2k``, ``codec_reset_2k``, ``codec_reset_offer_2k``, ``codec_unc_roots_2k``,
  ``codec_ooo_2k``, ``codec_switch_2k``, the latency figures (``codec_latency_2k``, targets
  560 and 24 cycles) and the lane rate at ``t = 40`` with 20 errors (``codec_tput_2k``) and
  at the configuration's cache-read condition, ``t = 72`` with 40 errors
  (``codec_tput_t72_2k``), both against 64 bits per cycle per lane.

The reference-class test ``ref_bch`` (``dv/ref``) has no datacenter_2k line yet: its list of
vector ``t`` covers GF(2^13) and GF(2^14) only, so the classes are not checked against
the GF(2^15) vectors. The codec bench takes the expected verdicts of uncorrectable sectors
from them; the corrected sectors and encoded areas are checked against the galois vectors
and, for random sectors, against the reference encoder.

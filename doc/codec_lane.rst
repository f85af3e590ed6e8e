Codec lane: combined encoder and syndrome unit
==============================================

A lane (``idn_lane``) queues up to three sector jobs, encode or decode, works on one at a
time, reads its slot through its buffer client port at ``p = LANE_W`` bits per cycle and, for a decode job,
returns the syndromes ``S_1 .. S_2t`` with the CRC-32 and the stored metadata
(``syn_job_t``); for an encode job it writes the spare words (address tag, CRC-32, parity,
zero pad) and returns ``idn_enc_done_t``. The architecture follows "An MPCN-Based BCH Codec
Architecture With Arbitrary Error Correcting Capability" (IEEE Trans. VLSI Systems, July
2015), sections III (multiple-t encoder from minimal-polynomial sub-LFSRs) and IV (combined
encoder and syndrome calculator with basis transformers). This chapter derives every
identity the RTL relies on.

Files: ``idn_lane.sv`` (job queue, streams, CRC, decode side, control), ``idn_lane_enc.sv``
(encode side: metadata insertion, message funnel, parity launch, with the spare writer),
``idn_lane_rd.sv`` (buffer port, word FIFO, units), ``idn_lane_cascade.sv`` (sections, token
chain, parity groups), ``idn_lane_sec.sv`` (one section), ``idn_lane_syn.sv`` (syndromes,
clean flag), ``idn_lane_wr.sv`` (spare words), ``idn_lane_tab_pkg.sv`` with the generated
tables ``rtl/codec/tables/idn_lane_tables_m14_p64.svh``, ``idn_lane_tables_m13_p16.svh`` and
``idn_lane_tables_m15_p64.svh`` (the datacenter_2k configuration: GF(2^15), 64-bit lanes)
(generator ``rtl/codec/gen/gen_lane_tables.py``, which checks every table against direct
polynomial evaluation and against zlib before writing).

Sections and minimal polynomials
--------------------------------

Section ``i`` (``i = 0 .. T_MAX-1``) implements ``M_(2i+1)``, the minimal polynomial of
``alpha^(2i+1)``. In GF(2^14) (``x^14 + x^10 + x^6 + x + 1``) the odd minimal polynomials
up to ``M_143`` are all distinct; in GF(2^13) (``x^13 + x^4 + x^3 + x + 1``) those up to
``M_15`` are distinct, and in GF(2^15) (``x^15 + x + 1``) those up to ``M_143`` (checked
with the galois package). So ``g_t`` is the product of the first ``t`` section polynomials
with no repetition. One of them has a degree below ``m``:
``alpha^129`` lies in the subfield GF(2^7) (``129 = (2^14-1)/(2^7-1)``), so ``M_129`` has
degree 7, and for ``t >= 65`` ``deg g_t = 14t - 7``. GF(2^13) has no proper subfield
beyond GF(2). The proper subfields of GF(2^15) above GF(2) are GF(2^3) and GF(2^5), which
hold ``alpha^j`` only for ``j`` a multiple of ``(2^15-1)/(2^3-1) = 4681`` or
``(2^15-1)/(2^5-1) = 1057``; no odd ``j <= 143`` is one, so every section polynomial has
degree 15 and ``deg g_t = 15t`` for every ``t <= 72``. Two odd ``j, j' <= 143`` are never
in one cyclotomic coset either: ``j' = j 2^k mod (2^15-1)`` rotates the 15-bit pattern of
``j``, and a rotation that keeps every set bit within bits 0..7 is a plain left shift,
which makes ``j'`` even.

Degree deficit. Let ``D(t) = m t - deg g_t`` (0, or 7 for GF(2^14) with ``t >= 65``;
always 0 in GF(2^13) and GF(2^15)). The
specification's parity ``p(x) = u(x) x^(mt) mod g_t(x)`` then has degree below
``mt - D``: the top ``D`` bits of the ``mt``-bit parity field are zero, and
``p = (u x^D) x^(deg g) mod g``, the parity of the message ``u(x) x^D`` in the usual
systematic sense. The lane encodes ``u(x) x^D`` (the message followed by ``D`` zero bits)
and places ``D`` zero bits ahead of the parity it computes. The reference vectors are
made the same way (galois encodes ``u || 0^D``).

Time-domain view of the encoder
-------------------------------

Take the codeword bits in stored order (highest power first) as a sequence ``c[n]``.
``c(x) = q(x) g(x)`` becomes ``c = G * q`` with ``G(z) = 1 + g_(r-1) z^-1 + ... + g_0 z^-r``
(the reference, section III, eqs. 12-14), so ``q = c / G``: an IIR filter. With
``G = M_1 M_3 ... M_(2t-1)`` it is the cascade ``x_0 = c``, ``x_i = x_(i-1) / M_i`` with
``q = x_t``, each section ``x_i[n] = x_(i-1)[n] + sum_j a_ij x_i[n-j]`` (``a_ij`` the
coefficient of ``z^-j`` of ``M_i``; table ``SEC_TAP``). During the ``k`` message samples
``c = u``. In the parity samples the quotient is zero (``deg q = k - 1``), so
``0 = x_t[n] = c[n] + f_1[n] + ... + f_t[n]`` with ``f_i`` the feedback sum of section
``i``: the parity bit is the XOR chain of the feedbacks taken at stage ``t``, the t-select
multiplexer of the reference's Fig. 4(b).

Unrolled IIR section
~~~~~~~~~~~~~~~~~~~~

A section's state is the last ``m`` samples of its output, ``s_l = x[n-l]``. Over one block
of ``p`` samples, linearity gives ``x[n+k] = sum_(j<=k) h[k-j] in[n+j] + sum_l G[k][l] s_l``
with ``h`` the impulse response of ``1/M`` (table ``SEC_H``) and ``G`` its free response
(table ``SEC_G``). The input part is Toeplitz: output bit ``r`` (sample ``p-1-r``) uses the
input mask ``H << r``. ``idn_lane_sec`` evaluates this as one flattened XOR matrix per
output bit, no chain of one-bit steps. Since ``p >= m``, the new state is the last ``m``
output samples, the low ``m`` bits of the output block register: one ``p``-bit register per
section serves as state and as the block passed to the next section. For a section of
degree ``d < m`` the columns ``l > d`` of ``G`` are zero.

Parity phase as FIR filters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The relation ``x_(i-1) = M_i * x_i`` holds for every sample, message or parity. In the
parity phase ``x_t = 0``. Running sections ``t, t-1, .., 1`` as FIR filters
``x_(i-1)[n] = x_i[n] + sum_j a_ij x_i[n-j]`` from ``x_t = 0`` therefore reproduces, sample
for sample, the sequences of the IIR cascade driven by the t-select feedback: both satisfy
the same relations from the same histories (the FIR state of section ``i`` is the last
``m`` samples of ``x_i``, the IIR state at the end of the message phase), and these
determine ``x_(t-1), .., x_0`` uniquely. The output of section 1 is ``c``, the parity. The
FIR form unrolls trivially: output bit ``r`` is ``ext[r] ^ ^(ext[r+1 +: m] & TAP)`` over the
window ``ext = {state, block}``, at most ``weight(M_i)`` inputs (14 in GF(2^14), 15 in
GF(2^15)).

Systolic skew and mode sharing
------------------------------

Message phase: section ``i`` takes section ``i-1``'s output block register one cycle
later; a token chain (valid, first, last) tells each section when to step, so a bubble in
the message stream is a bubble in the chain. A section takes its input from the broadcast
decode block or from the section below; the matrix is shared by both modes. At the last
message token each section copies its next state into its FIR state register, so the next
sector's message phase overlaps the parity phase.

Parity phase: when the last token has passed section ``t``, the lane launches
``ceil(P(t)/BB)`` blocks at the section ``t`` (one-hot ``fir_tsel``, input forced to zero);
FIR sections are grouped by two between registers, so the parity of section 1 appears
``ceil(t/2)`` cycles after the launch. A sector's parity wave must end before the next
sector's last message block reloads the FIR states; the lane holds that block otherwise
(``par_busy``). With ``T_MAX = 72`` the wave ends ``t + ceil(t/2) + 16 + 2 <= 126`` cycles
after the last message block (datacenter; 17 parity units and 127 cycles with 2 KiB
sectors), inside the 129-130 blocks of the next message (257 with 2 KiB sectors): no bubble
(checked at elaboration).

Syndrome mode: the decode block is registered into one copy per eight sections (fan-out)
and every section takes it the next cycle from its own state. The skew does not apply.
Changing mode: an encode job waits for the decode blocks to leave the copy stage and for
the syndromes to be captured; a decode job waits until no message token is left in the
cascade (at most ``T_MAX`` cycles after the last message block). Back-to-back jobs of one
kind run without a bubble at any mix of ``t``.

Message alignment. The message ``u`` is ``8(S+8)`` bits, a whole number of blocks in every
configuration (129 blocks of 64 bits, 260 of 16, 257 of 64 with 2 KiB sectors). With a
deficit ``D > 0`` the stream ``0^(p-D) u 0^D`` is fed instead (leading zeros leave the zero
state unchanged): a funnel shift by ``p - D`` and one more block, so the parity phase still
starts on a block boundary. The spare writer shifts the FIR output right by ``D`` bits (the
``D`` zero bits at the top of the field). No mask is needed after the field: with a zero
input, section ``t`` outputs zeros after ``deg M_t`` samples, section ``t-1`` after
``deg M_t + deg M_(t-1)``, and the parity stream is zero from sample ``deg g_t`` on, so
the ``e`` pad bits and the rest of the last block come out zero.

Syndromes from the section states
---------------------------------

Feeding the stored stream ``r`` (``N`` samples, right-aligned, leading zeros harmless)
into ``1/M`` of degree ``d`` gives ``x``. With ``M(x) = sum_(j=0..d) a_j x^(d-j)``,
``M(x) X(x) = x^d r(x) + T(x)`` where ``X`` is the polynomial of ``x`` and
``T(x) = sum_(a=0..d-1) x^(d-1-a) sum_(l=1..d-a) a_(a+l) s_l`` collects the terms past the
last sample, a linear function of the final state ``s``. Evaluating at a root
``alpha^o`` of ``M`` gives ``S_o = r(alpha^o) = alpha^(-o d) T(alpha^o)``: a constant
``m x m`` matrix of the state, the basis transformer of the reference (eq. 26) merged with
the map from the IIR state to the remainder. Even syndromes are squares,
``S_(o 2^k) = S_o^(2^k)``; squaring is linear over GF(2), so each ``S_j``
(``j = 1 .. 2 T_MAX``) is one matrix (table ``SYN_BT``) of the state of the section of the
odd part of ``j``, at most 12 inputs per bit. ``S_j = 0`` for ``j > 2t``.

Clean. ``s -> T`` is triangular with unit anti-diagonal, ``T -> b = r mod M`` is a product
by ``x^(-d)`` modulo the irreducible ``M``, and ``b -> b(alpha^o)`` is injective for
``deg b < d``. So the low ``d`` state bits of a section are zero exactly when its
syndromes are; ``clean`` is the OR-reduction of those bits over the sections below ``t``,
taken with the syndromes one cycle after the last block has updated the states.

Right alignment and units
-------------------------

The read side cuts buffer words into ``p``-bit units in byte order (byte ``q`` of a unit
at bits ``[p-1-8q -: 8]``, the byte reversal of the little-endian word lanes). Decode
blocks are right-aligned: block ``b`` is the last ``z`` bytes of unit ``b-1`` followed by
the first ``BB - z`` bytes of unit ``b`` (``BB = p/8``, ``z = (BB - A mod BB) mod BB``), a
byte funnel; the number of blocks equals the number of units ``ceil(A/BB)``. The CRC and
the encoder message use the units as they are (left-aligned).

CRC-32
------

The reflected CRC register update over one unit is linear in (state, data): one
``32 x (32 + p)`` matrix (tables ``CRC_FS``, ``CRC_FD``), applied to the data units
``0 .. S/BB-1`` with the state forced to all ones on the first. The address tag is folded
in by a four-byte matrix (``CRC_4S``, ``CRC_4D``) and the result inverted: encode uses the
job's tag, decode the stored tag (bytes ``S .. S+3``), so ``crc_calc`` is the CRC of the
bytes ``0 .. S+3`` as read. The encoder inserts the tag and CRC units after the data while
the unit stream holds (the CRC register must not move), ``8/BB`` cycles per sector.

Buffer port
-----------

Requests go through one register; spare-word writes have priority. A read is issued only
when the three-word FIFO has room for it, counting requests in the port, in flight and
held (``resv``), so a response never finds the FIFO full. The FIFO falls through when
empty: a response that finds it empty is cut into its first unit in the cycle it arrives.
The read side runs ahead into the next queued job (three-entry job queue), so sectors
follow each other with no bubble. ``enc_done`` leaves after the buffer has accepted the sector's last spare word.

Job switch
----------

The job queue has three entries with three indices: write, read (the job whose words the
read side requests) and use (the job whose units the converter counts), and two counts
(jobs queued, jobs not yet read) from which the full flag and the stream state come. The
read pointer moves on in the cycle the last word of its job is requested, whatever the
position of the unit side, so the next job's first request is issued in the cycle after
the job is in the queue, or, when the three words of read-ahead are all reserved, in the
cycle the FIFO head is popped. The converter starts the next job's units on the next word
after the last unit of the previous one (the rest of that word is dropped), with no cycle
in between. With a job queued behind the one in use, the next job's first words are
therefore requested about three words (24 units datacenter, 12 boot) before the current
job's last unit, and its first unit follows that last unit in the next cycle.

A job taken into the queue in cycle ``p`` of an idle lane has its first unit in cycle
``p + L0``: one cycle to the read pointer, the request register, the buffer read latency
(3 cycles in the top, ``RD_LAT`` of the buffer chapter) and the unit stage; ``L0 = 6`` in
the top and 5 in the codec bench (buffer model latency 2). A job taken ``o`` cycles before
the previous job's last unit (cycle ``e``) has its first unit in cycle
``max(e + 1, p + L0)``: no gap when ``o >= L0 - 1``, a gap of ``L0 - 1 - o`` cycles
otherwise. The dispatcher (codec chapter) gives a job to a lane with an empty stream, else
to a lane whose read side still reads its only job (``ahead_o``), else to a lane with a
job queued behind the one it streams (``deep_o``; the third entry is what lets such a
lane take it). For an ``ahead`` lane, when that job's last word is requested the lane
still holds its read-ahead (up to three words, 24 units in the datacenter configuration
and 12 in the boot one), more than ``L0``, so the new job follows without a gap unless
bank waits have emptied the read-ahead; for a ``deep`` lane a whole sector is ahead of
the new job. A job goes to a lane near the end of its only job only when every other
lane is in that state or holds three jobs; only then can a gap remain, at most ``L0 - 1``
cycles (5 in the top) when the job arrives with the last unit. With a two-entry queue a
lane streaming one job with one queued was full, so a job arriving while every lane was
either full or at the end of its only sector went to the ending lane (the case that the
top-level figure below measured).

Measured by ``codec_switch_dc`` and ``codec_switch_boot`` (lane probe on the job queue and
the unit stream; see the test's header). ``L0`` is 5 cycles in both configurations
(buffer model latency 2). (a) Every lane streaming, all ending within a few cycles of each
other, one more sector arriving: taken 4 to 30 cycles before the lanes' ends (datacenter;
4 to 17 boot), it follows with no gap; taken 3, 2 or 1 cycles before, it leaves 1, 2 or 3
cycles (``L0 - 1 - o``: every lane is at the end of its sector); every first unit is at
``max(e + 1, p + L0)``. (b) One lane 1 to 4 cycles from the end of its sector, the others
about half a sector from theirs: every arriving sector goes to a lane that reads it in
time and follows with no gap (eight rounds). (c) One lane 1 to 4 cycles from the end of
its only sector, every other lane streaming one sector with a second queued behind it:
every arriving sector goes to a lane with a queued job and follows with no gap (eight
rounds, datacenter only: it needs two lanes). ``t`` switches between ``T_MAX``, ``T_MIN``
and random from job to job in every part. The same test on an earlier version (where no
lane had nothing outstanding, the dispatcher chose the lowest lane with room; the word
FIFO did not fall through) measured ``L0 = 6`` and failed part (b): each of the eight
sectors went behind the ending lane, with gaps of 4, 3, 2 and 1 cycles (``L0 - 1 - o``).
Part (c) on this version: every arriving sector went to lane 1, behind its queued job,
with no gap (``codec_switch_dc``: 70 switches, 67 without a gap, the three with a gap all
in part (a) at offsets 1 to 3). The same test on the two-entry queue failed part (c): each
sector taken 1, 2 or 3 cycles before the end went behind the ending lane (the others were
full), with gaps of 3, 2 and 1 cycles.

In the top (``top_codec_tput_dc``: datacenter, all channels reading, t = 40 with 20
errors, 2,048 sectors) every lane streams 64.00 bits per cycle while it has work: lanes 0
to 3 took 76,176, 73,692, 69,552 and 63,204 units in exactly as many cycles with work, so
no cycle of a lane with a job was lost (``top_codec_tput_dc`` on this version's RTL). An
earlier version with this queue was not kept: with the programs reserved in command order
it lowered the sequential program figure at the top (``top_acc_prog_dc``, 24.86 / 24.57 to
23.32 / 22.84 bytes per cycle, whole run / steady); with the scheduler's channel-balanced
program choice it takes 28.32 / 28.10 (28.45 / 28.17 with the two-entry queue). With the
two-entry queue and the same order without the ``deep`` class the worst lane measured 63.95
(lanes 64.00, 64.00, 63.98, 63.95): lane 3 lost 49 of 63,253 cycles to switch gaps of jobs
that reached it within three cycles of the end of its only sector while every other lane
was full (two jobs) or also at its end; with the lowest lane with room chosen and a word
FIFO that did not fall through, about 63.7.

Measured (lane test, ``dv/codec/lane``)
---------------------------------------

Full rate, no back-pressure, back-to-back jobs of one ``t``: decode takes exactly
``ceil(A(t)/BB)`` cycles per sector (datacenter 130 at t = 4, 138 at t = 40, 145 at
t = 72; boot 264 at t = 4, 267 at t = 8); encode 129 cycles per sector (130 for
``t >= 65``), boot 260; datacenter_2k (``lane_2k_rate_t40``, ``lane_2k_rate_t72``) decode
267 at t = 40 and 274 at t = 72, encode 257. Last decode block into the sections to
``syn_valid_o``: 2 cycles in every configuration.
The word FIFO holds three words: two words of read-ahead (16 blocks datacenter) cover the
buffer latency and bank arbitration at full rate, and bound the time from the last
buffer response of a sector to its syndromes (the clean-sector latency of the codec
chapter). With four words the codec bench measured 32 cycles for a clean sector against
the target of 24; with three, 24 (``codec_latency_dc``), while the lane rate tests still
measure full rate.

Logic depth (XOR2 levels, from the generated tables): IIR section output bit at most 51
inputs (6 levels) plus the input select, FIR group of two sections 2 x 4 levels plus the
zero select, syndrome matrices 12 inputs (4), CRC 52 inputs (6). The encoder funnel
(variable shift by ``p - D``) and the spare-word funnel are 7 levels of 2:1 multiplexers.

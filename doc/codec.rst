Codec decode back half
======================

This chapter describes the key equation solver pool, the Chien search engines, the
correction and check unit and the codec top. The lane (encoder, syndrome unit, CRC) is described in
the lane chapter. References to "the reference document" mean *An MPCN-Based BCH Codec
Architecture With Arbitrary Error Correcting Capability* (IEEE Trans. VLSI Systems,
July 2015), section V.

Key equation solver (``idn_kes``, ``idn_kes_pool``)
---------------------------------------------------

Algorithm as implemented
~~~~~~~~~~~~~~~~~~~~~~~~

Inversionless Berlekamp-Massey for binary BCH, ``t`` iterations (the discrepancies of the
odd steps are zero because ``S_2i = S_i^2``). With ``sigma^(0) = lambda^(0) = 1``,
``gamma^(0) = 1``, ``L^(0) = 0``, iteration ``r = 0 .. t-1`` is::

  delta^(r)     = sum_i sigma_i^(r) S_(2r+1-i)
  upd           = delta^(r) != 0 and L^(r) <= r
  sigma^(r+1)   = gamma^(r) sigma^(r) + delta^(r) x lambda^(r)
  lambda^(r+1)  = upd ? x sigma^(r) : x^2 lambda^(r)
  gamma^(r+1)   = upd ? delta^(r) : gamma^(r)
  L^(r+1)       = upd ? 2r + 1 - L^(r) : L^(r)

The result is a nonzero multiple of the error locator; ``L`` is its degree. ``L > t``
flags the sector uncorrectable (``deg_over_t``) and no search follows. The output is the
reversed locator ``loc[j] = sigma_(L-j)``, formed by a logarithmic shifter of the
coefficient vector reversed at ``T_MAX`` by ``T_MAX - L`` places.

Discrepancy look-ahead
~~~~~~~~~~~~~~~~~~~~~~

A direct discrepancy needs the whole updated ``sigma`` and puts a multiplier and a
``W``-input XOR tree behind the update multipliers. Define
``A^(r) = sum sigma_i^(r) S_(2r+3-i)`` and ``B^(r) = sum lambda_(i-1)^(r) S_(2r+3-i)``.
Substituting the update gives::

  delta^(r+1) = gamma^(r) A^(r) + delta^(r) B^(r)
  B^(r+1)     = upd ? A^(r) : B^(r)          (lambda is x sigma or x^2 lambda)
  A^(r+1)     = gamma^(r) A2^(r) + delta^(r) B2^(r)

with ``A2^(r) = sum sigma_i^(r) S_(2r+5-i)`` and ``B2^(r) = sum lambda_(i-1)^(r)
S_(2r+5-i)``, sums over the *input* state of iteration ``r``. Every processing element
(PE) therefore has four multipliers: ``gamma sigma_i``, ``delta lambda_(i-1)`` (the update)
and ``sigma_i S``, ``lambda_(i-1) S`` (the look-ahead products), followed by one ``W``-input
XOR tree per sum that accumulates over the passes. In the first pass of iteration ``r``
the scalar unit forms, from the completed sums of iteration ``r-1``::

  A^(r)       = gamma^(r-1) A2^(r-1) + delta^(r-1) B2^(r-1)
  delta^(r+1) = c1 A2^(r-1) + c2 B2^(r-1) + delta^(r) B^(r)

where ``c1 = gamma^(r) gamma^(r-1)`` and ``c2 = gamma^(r) delta^(r-1)`` were registered in
the iteration before. No multiplier feeds another multiplier in the same cycle; the
longest path is a multiplier, a 37-input XOR tree and one XOR (about 16 XOR levels). The
start values are ``delta^(0) = S_1``, ``B^(0) = S_2``, ``A2^(-1) = S_3``, ``B2^(-1) = 0``,
``gamma^(-1) = 1``, ``delta^(-1) = 0``, ``c1 = 1``, ``c2 = 0``.

Fold schedule and cycle count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``W = SOLVER_PE`` PEs serve the ``t + 1`` coefficients in ``P = ceil((t+1)/W)`` passes
(``P <= 2`` by the configuration check). The high coefficients go first: coefficient ``i``
reads ``sigma_(i-1)``, ``lambda_(i-1)`` and ``lambda_(i-2)``, which are lower and still
hold the previous iteration's values. The syndromes sit in a shift register that moves two
places per iteration so that the PE of coefficient ``i`` always reads ``S_(2r+5-i)`` at a
fixed place (one 2:1 multiplexer per PE for the fold). A sector takes one load cycle,
``t P`` iteration cycles and one output cycle. Measured by ``tb_kes`` (accepting clock
edge to result valid, idle solver):

========================  ==========  =====  ==============
Configuration             t           P      cycles
========================  ==========  =====  ==============
datacenter (W = 37)       72          2      145
datacenter (W = 37)       40          2      81
datacenter_2k (W = 37)    72          2      145
datacenter_2k (W = 37)    40          2      81
boot (W = 5)              8           2      17
boot (W = 5)              4           1      5
========================  ==========  =====  ==============

The datacenter_2k rows are measured by ``kes_2k`` over GF(2^15); the cycle count does not
depend on the field, only the multipliers widen to 15 bits.

At ``t = 40`` the two passes make a sector take 81 cycles, not 45: four solvers still give
one sector per 21 cycles, inside the four lanes' rate of one sector per about 35 cycles.

The boot solver has ``W = 5``, the fewest PEs that keep ``t = 8`` within two passes
(``ceil(9/5) = 2``): its one 16-bit lane takes about 270 cycles per sector, so 17 solver
cycles leave it idle most of the time, and one pass per iteration (``W = 9``, 9 cycles)
bought nothing but four more PEs of four GF(2^13) multipliers each. With ``W = 5`` the boot
codec is 65,754 cells instead of 69,478 (``make synth RUNS=boot``, per-unit statistics).
The boot ``t = 8`` latency grows by the 8 cycles of the second passes (table below).

Pool
~~~~

The dispatcher gives a sector to the lowest idle solver; each solver keeps its sector's
``t`` and context, so ``t`` may change on every sector. Results leave through a
round-robin arbiter in finishing order and are matched by the slot in the context.

Chien search (``idn_chien``)
----------------------------

Grouped basis transformer
~~~~~~~~~~~~~~~~~~~~~~~~~

The search evaluates ``sigma~(alpha^i) = sigma~_0 + sum_(j>=1) sigma~_j alpha^(ij)`` for
``i = 0 .. n'-1``. Following the reference document (eqs. 28 to 33), coefficient ``j`` is
written in the power basis of ``alpha^j``: ``sigma~_j = T_j(alpha^j)`` with
``T_j = IBT_j sigma~_j`` (the inverse of the basis transformer ``BT_j`` whose column
``k`` is ``alpha^(jk)``; every ``M_j``, ``j <= T_MAX``, has degree ``m`` in the shipped
fields, which the generator checks). Then ``sigma~_j alpha^(ij) = D_j(alpha^j)`` with
``D_j = x^i T_j mod M_j``: the state ``D_j`` is a sub-LFSR of the minimal polynomial
``M_j``, advanced ``p`` steps per cycle by the constant matrix ``x^p mod M_j``.
For position ``i + q`` of the cycle, ``x^q D_j`` evaluated at ``alpha^j`` equals
``sum_k d_(j,k) alpha^(j(k+q))``, so::

  sigma~(alpha^(i+q)) = sigma~_0 + sum_(j,k) d_(j,k) alpha^(j(k+q))
                      = sigma~_0 + sum_v ( XOR_(j(k+q) = v) d_(j,k) ) alpha^v

the grouped basis transformer of eq. 33 for position ``q``: state bits whose columns are
the same power ``alpha^v`` are XORed first, then one ``m``-row matrix gives the value. The
intermediate states ``x^q D_j`` of the MPCN chain are not formed; their composition with
the grouped transformer is one constant ``m x (m T_MAX)`` mask per position and output
bit, a balanced XOR tree of about 10 levels instead of a chain of ``p`` MPCN steps.

Order of positions
~~~~~~~~~~~~~~~~~~

Cycle ``c`` searches positions ``cP .. cP+P-1``, which are lane block ``b = B-1-c`` with
mask bit ``r`` = position ``(B-1-b)P + r`` (bit ``P-1`` is the earliest stored bit). Blocks
therefore leave **from the end of the area backwards**, block ``B-1`` first and block 0
(with the ``8 z`` pad positions above ``n'-1``, never counted) last. Every block is
emitted, zero masks included, with the sector's pad byte count, and the last one is
flagged; the root count follows once the last block has left the output FIFO. A root
count that differs from the degree makes the sector uncorrectable.

Pipeline: state register, grouped transformers (registered), zero detection (registered),
output FIFO of six blocks and root count. The search advances only while the FIFO has room
for everything in flight. ``B = ceil(A(t) / (P/8))``: 145 cycles at ``t = 72``
(datacenter), 274 (datacenter_2k), plus 3 cycles to the first block.

Tables
~~~~~~

``rtl/codec/gen/gen_chien_tables.py`` writes one package per configuration
(``IBT``, ``STEP``, the position masks ``EV``, and the CRC fold matrices below), checks
them against direct evaluation with the galois package and against zlib, and marks the
output generated: ``idn_chien_tab_m14_p64_s1024_t72`` (datacenter),
``idn_chien_tab_m13_p16_s512_t8`` (boot) and ``idn_chien_tab_m15_p64_s2048_t72``
(datacenter_2k; ``EV`` is 960 masks of 1,080 bits). ``idn_chien`` and ``idn_corr_fold``
select the package by field, lane width, sector size and ``T_MAX`` in one generate branch
each and stop at elaboration when none matches.

Correction and check (``idn_corr``)
-----------------------------------

Files: ``idn_corr.sv`` (one fold stage and one error-word queue per Chien engine, and the
read-modify-write engine), ``idn_corr_fold.sv``, ``idn_corr_q.sv``, ``idn_corr_rmw.sv``.
The fold stage turns the engine's blocks into buffer-word error masks and the sector's
result; the queue holds a sector's masks until that result is known and passes them on
only for a ``CORRECTED`` sector; the engine applies them to the buffer.

Fold stage (``idn_corr_fold``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per Chien engine; it takes the engine's backward block stream (block ``B-1`` first,
block 0 last, the pad byte count ``z`` on every block) at one block per cycle. Write
``PB = p/8`` and ``CPW = AXI_DW/p`` (chunks per buffer word, 8 datacenter, 4 boot).

*Re-alignment.* Block ``b`` holds area bytes ``bPB - z + q`` (``q`` its byte in time, at
mask bits ``[p-1-8q -: 8]``, bit 7 of the stored byte on top). The area-aligned chunk
``c`` (bytes ``cPB .. cPB+PB-1``, byte ``i`` at bits ``[8i+7:8i]`` as in a buffer word)
is then byte ``i + z`` of ``{block c+1, block c}`` after a byte reversal of each block:
its low ``PB - z`` bytes come from block ``c``, the rest from block ``c+1``, which the
backward stream delivered one cycle earlier. One byte funnel by ``z`` (stage 0) gives
chunk ``c`` when block ``c`` arrives; block ``B`` does not exist (zero), so the bytes of
chunk ``B-1`` past the area are zero, and the front pad of block 0 falls out of chunk 0.

*Word masks.* Chunk ``c`` is chunk ``c mod CPW`` of buffer word ``c / CPW``. Since the
stream runs backwards, a word is complete when its chunk 0 arrives; the word's mask is
queued (slot, word, mask) only when any chunk of it is nonzero. Every error position
``0 .. n'-1`` lies in the area, so the masks cover the data, the address tag, the CRC, the
parity and its pad bits alike, and the slot holds the whole corrected area after a
``CORRECTED`` result.

*CRC fold.* Let ``e`` be the error pattern, ``e_c`` chunk ``c`` of it restricted to bytes
``0 .. S+3`` (the chunk holding byte ``S+3`` is cut after it; chunks above contribute
nothing), and ``Z`` the step of the reflected CRC register over ``PB`` zero bytes. The CRC
is affine, so ``CRC(r + e) = CRC(r) + L(e)`` with the linear part
``L(e) = sum_c Z^(S+4-(c+1)PB) K e_c``, ``K`` the register contribution of one chunk from
a zero register. The backward Horner scheme ``Q <- Z^(-1) Q + K e_c`` from ``Q = 0`` at the
sector's first chunk gives ``Q = sum_c Z^(-c) K e_c`` after chunk 0, and
``crc_lin = Z^(S+4-PB) Q = L(e)``. The tables ``CRC_ZINV`` (``Z^(-1)``), ``CRC_K`` and
``CRC_F`` (``Z^(S+4-PB)``) are generated and checked against zlib. Datapath: stage 1
registers the chunk with its CRC cut; stage 2 is one ``32 x (32 + p)`` XOR matrix between
the ``Q`` register and that input register (at most 96 inputs, 7 XOR2 levels); stage 3
applies ``F`` (32 inputs) from the registered final ``Q`` into the ``crc_lin`` register. No
combinational path crosses more than one wide matrix.

*Stored fields.* The chunks of bytes ``S .. S+7`` (one chunk datacenter and datacenter_2k,
four boot) are kept: ``e_atag`` (bytes ``S .. S+3``) and ``e_crc`` (bytes ``S+4 .. S+7``),
little-endian like the fields themselves.

*Checks.* With the root count of the engine (``idn_chien_done_t``, offered after the
sector's last block): ``roots == deg`` and ``deg != 0`` (a nonzero syndrome with a
degree-0 locator locates nothing), else ``UNC_ROOTS``; ``crc_calc ^ crc_lin ==
crc_stored ^ e_crc``, else ``UNC_CRC``; ``atag_stored ^ e_atag == atag``, else
``UNC_ATAG``; otherwise ``CORRECTED`` with ``cbits = deg``, in that priority. The result
goes to a two-entry end FIFO and an end marker enters the word FIFO (four entries) behind
the sector's last word. The marker takes the word FIFO input only in a cycle without a
word push (a word is pushed at most every ``CPW`` chunks), so the chunk pipeline never
waits for it. The end stage holds one sector; the next sector's last chunk would wait in
stage 1 while it is busy (it never does: sectors are at least 130 blocks long). The
marker waits for the root count while the next sector's first blocks go on, so the first
words of the next sector may enter the word FIFO before it; its last word cannot (its last
chunk waits for the end stage).

Error-word queue (``idn_corr_q``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per fold stage, between its word FIFO and the read-modify-write engine. The root
count, and with it every check, is known only after a sector's last block, while its words
leave the fold stage during the search. The queue therefore holds each sector's words and
writes none of them back before the sector's result: the words of a ``CORRECTED`` sector
go on to the engine followed by the end marker, those of any other result (``UNC_ROOTS``,
``UNC_CRC``, ``UNC_ATAG``) are discarded and only the marker goes on. An uncorrectable
sector leaves its slot as it was read, so a retry or a raw read-back of the slot sees the
flash data. The codec bench checks the slot bit for bit after every uncorrectable result;
test ``codec_unc_roots`` (both configurations) drives ``t + 1`` errors that fail only at
the root count, with roots found, at every vector ``t``.

*What is queued.* The fold stage's word masks (word index and ``AXI_DW``-bit mask), not the
Chien engine's blocks: a word is one read-modify-write on the port, while the blocks of a
word, up to ``CPW`` of them, would each cost one if applied separately, and the fold stage
(whose re-alignment and CRC fold need the whole block stream, zero blocks included) already
merges them. A sector has at most ``MAXW = min(T_MAX, W)`` nonzero words, ``W`` the words of
the largest area (19 datacenter, 35 datacenter_2k, 67 boot): every nonzero word holds at
least one root, and a locator that is searched has a degree of at most ``t``, hence at most
``t`` roots. So ``MAXW`` is 19 datacenter, 35 datacenter_2k and 8 boot.

*Storage.* Words: an ``idn_fifo`` with ``USE_RAM`` (two-port RAM wrapper, read-ahead output
stage) of ``QD = 2 MAXW`` entries of ``IDN_BWORD_W + AXI_DW`` bits: 38 x 519 bits per queue
datacenter (19,722 bits, 78,888 for the four queues; datacenter_2k 70 x 519 bits, 36,330
per queue and 290,640 for the eight), 16 x 71 boot (1,136 bits: under the
wrapper's 4,096-bit macro threshold, so a flop array, about a tenth of the boot codec's
cells; the boot queue depth is set by the liveness rule below, not by the rate, and the
word mask cannot be narrower than the bus word). Sector records: a
two-entry flop FIFO of (result, word count). Two sectors' words are needed for two
reasons. Liveness: when a marker waits for the root count, the words of the sector ahead of
it (up to ``MAXW``) and the first words of the next sector (up to ``MAXW - 1``) may both be
in the queue with no record to drain; with less room the fold stage would stall for good
(checked at elaboration). Rate: the Chien engine starts the next search in the last cycle of
the current one, so the next sector's words arrive while the previous sector drains.

*Counting.* Words are counted in runs of one slot (at most two runs open: the sector of the
next marker and the one after it; a slot holds one job at a time, so consecutive sectors
of a fold stage have different slots). A marker takes the count of the oldest run when that
run is its slot, else zero (a sector without a nonzero word, for example a root failure
with no root found), and pushes (result, count) into the record FIFO.

*Output.* The head record releases (``CORRECTED``) or discards (every other result) its
count of words from the word queue, one per cycle, then offers the end marker with its
result; the engine pops the record with the marker. Assertions: at most ``MAXW`` words per
run, at most two runs, the words and the marker of a sector name the same slot, only the
words of a ``CORRECTED`` record leave, the counts never exceed the queue contents, and the
output valid/ready rule.

Read-modify-write engine (``idn_corr_rmw``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One engine on the correction unit's buffer port serves every error-word queue. A round-robin
arbiter takes one queue head per cycle; a request counts only when it can be taken
(so every grant is a transfer): a word needs a free table entry and no table entry with
the same slot and word, a marker room in the pending-result FIFO.

*Table.* Eight entries (slot, word, mask), allocated and freed in order, with four
pointers: allocation, next read, next response, next write. A taken word is allocated an
entry; its read is loaded into the port request register when no write is ready (writes
first); the response (in request order, a fixed latency after the grant, never
back-pressured) is XORed into the entry's mask; the write of the entry is loaded next and
the entry is freed when the buffer accepts it. A read is issued only for an allocated
entry, so its response always has room; reads go back to back while earlier words are
written. The same-slot-and-word check keeps a read from passing a pending write of that
word (possible only when a slot is decoded again while an earlier job's write is still in
the table). Only the released words of a ``CORRECTED`` sector reach the engine; words of a
killed slot (see aborts) are dropped.

*Results.* A marker records the number of words taken before it; the pending-result FIFO
(four entries) releases its head once as many writes were accepted (16-bit counters,
compared by their difference). So a sector's result leaves only after its last write was
accepted. Word lifetime in the table: taken, read on the port 2 cycles later, response
after the buffer latency, write on the port 2 cycles after the response.

*Rate.* Each word costs two port cycles (read and write). At ``t = 40`` with 20 errors per
sector about 12 distinct words of a sector are touched (about 18 words in the area), four
lanes deliver a sector each per 138 cycles: about 0.7 port requests per cycle against one.
The words of a sector now arrive in one burst after its result, one per cycle, so a sector
drains in about two cycles per word (about 24 cycles at ``t = 40``, 38 at ``t = 72`` with
every word in error) while its queue takes the next sector's words. At ``t = 72`` with
every word in error the four queues could ask for one word per 2 cycles together, about
the port rate; the queues and fold stages then wait, and the Chien engines on their
output FIFOs, without loss.

Codec top (``idn_codec``)
-------------------------

Files: ``idn_codec.sv`` (lanes, syndrome and locator routing, solver pool, Chien engines,
correction), ``idn_codec_disp.sv`` (dispatch), ``idn_codec_res.sv`` (result merge),
``idn_codec_slots.sv`` (slot tracking for aborts).

Pipeline
~~~~~~~~

*Dispatch.* A round-robin arbiter over the ``NUM_CH`` decode ports and the encode port
takes one job per cycle. A dropped decode job (``drop``: a sector of an aborted read, see
the PHY adapter chapter) is reported ``DROPPED``, a raw decode job ``CLEAN`` with
``cbits = 0``, a decode job with ``zero_cnt <= ERASED_THRESH`` (``ctl_i.erased_thresh``)
``ERASED``, all through a two-entry result FIFO without a lane: the erased decision is made
before decoding, so an erased sector is never read by a lane and never reaches the
solvers. Drop is tested first, then raw. Every other job goes to a lane whose three-entry
job queue has room, chosen in this order (the lowest lane within a class): a lane with no
job given and not returned; a lane whose unit stream is empty (nothing queued, unit stage
empty; its last result may still wait for a solver); a lane whose read side still reads
the words of its only job (``ahead``: the new job's first words are read before that
job's last units leave the word FIFO, so it follows without a gap; chapter "Codec lane:
combined encoder and syndrome unit", section "Job switch"); a lane with a job queued
behind the one it streams (``deep``: a whole sector of units is ahead of the new job);
any other lane with room, which holds one job whose words are all requested or only its
last unit. A job therefore never waits behind a streaming lane while another lane's
stream is empty, and is given to a lane near the end of its sector, where the read
latency can leave a gap, only when every other lane is in that state or full, that is,
holds three jobs (assertions in the dispatcher). The lanes ``ahead`` come before those
``deep`` so that a lane is not given a third job while another one that streams its only
job can still take one in time. A requester counts only when its destination can take it
and its slot holds no job of the codec, so every grant is a transfer and a free lane never
waits behind a blocked job; no job is taken while the reset is applied.

*Syndromes.* A round-robin arbiter over the lanes' ``syn_job_t`` outputs; a clean sector
(``ctx.clean``) is checked at once: ``crc_calc == crc_stored`` else ``UNC_CRC``, then
``atag_stored == atag`` else ``UNC_ATAG``, else ``CLEAN``, into a two-entry FIFO. The
others go to the solver pool when a solver is idle.

*Locators.* A locator with ``deg_over_t`` is reported ``UNC_DEG`` (two-entry FIFO) and not
searched; the others go to the lowest idle Chien engine (one per lane), whose block and
root-count streams feed its fold stage in the correction unit.

*Results.* Four sources (shortcuts, clean checks, degree failures, corrected sectors)
merge round-robin into one output register; encode done of the lanes merge into another.
Order between sectors is free. Back-pressure on either output stalls its sources, which
stall the units behind them (lanes, solvers, Chien engines) without loss.

Aborts
~~~~~~

The codec discards the work of an aborted tag's jobs, not their results: per buffer slot
it keeps busy (a job of the codec holds the slot, from its acceptance until its result or
encode done enters the output register), the owning tag, and kill. An abort pulse kills
every busy slot of the tag, and the correction unit skips the remaining buffer writes of a
killed slot. Lanes, solvers and Chien engines finish a killed job as usual, and its result
or encode done is still reported: the recovery engine frees the slot of a result whose tag
was aborted without delivering it, and the DMA counts the encode done back against the
aborted program before it frees the chain. A slot's contents after a killed correction are
undefined. A new job for a busy slot waits at the dispatch, so no late write of an earlier
job reaches a slot given to a new job.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A clean sector: the lane's syndromes to ``sec_res_valid_o`` 2 cycles (check register or
FIFO, output register). A sector with errors: syndrome arbitration, the solver (``tP + 2``),
the Chien engine (``B`` search cycles plus 3), the fold stage (4 cycles after the last
block to the end marker), the error-word queue (1 cycle from the marker to the first
released word), the read-modify-write of all the sector's words (two port cycles per word,
the last one the buffer read latency plus about 5 cycles), then 2 cycles to the output.
Because no word is written before the root count, the whole read-modify-write now follows
the search instead of overlapping it. Measured by the codec bench (tests
``codec_latency_dc`` and ``codec_latency_boot``, from the last buffer read response of the
sector on its lane port):

=====================================  ================  ===========  ==========
Figure                                 datacenter        boot         target
=====================================  ================  ===========  ==========
``t = T_MAX`` with ``T_MAX`` errors    360 (t = 72)      325 (t = 8)  400
clean sector, worst over the ``t``     24 (20 to 24)     15           24
=====================================  ================  ===========  ==========

Of a clean sector's cycles, 2 are the codec back half's; the rest is the lane's: its
word FIFO reads up to two words (16 blocks datacenter) ahead, so the last read response
of a sector comes up to about 18 cycles before its syndromes (lane chapter). With a
four-word FIFO the clean figure was 32 cycles. At ``t = 72`` with 72 errors nearly every
one of the 19 words of the area holds an error, and the sum is about 18 (lane) + 146
(solver) + 148 (search) + 48 (queue, read-modify-write of 19 words and output). When the
correction unit wrote each word back during the search, before the root count was known,
the same test measured 322 (boot 302, with the solver at W = 9); the difference, 38 cycles
(boot 15), is the read-modify-write of the words now held until the result.

Throughput: each lane, solver and Chien engine handles one sector at a time with its own
``t``; four solvers at ``t = 40`` give a sector per 21 cycles against the four lanes' one
per 35; each Chien engine searches a sector in ``B`` cycles, the lane's own rate; the fold
stages run at one block per cycle with no bubble between sectors, each error-word queue
holds the next sector's words while the previous sector drains, and the
read-modify-write engine has the headroom computed above. The Chien engine takes its
next locator in the last search cycle of the current one, so it needs ``B`` cycles per
sector, the lane's own rate.

Measured by the codec bench (tests ``codec_tput_dc`` and ``codec_tput_boot``, back-to-back
sectors on every channel port, ``t = 40`` with 20 errors datacenter, ``t = 8`` with 4
boot, no back-pressure): every lane reads at 64.00 bits per cycle (boot 16.00) and the
results follow at the same rate, with the error-word queues in place. An earlier Chien
engine that took its next locator only after its last search cycle measured 63.59 (boot
15.94).

Sizing of the datacenter_2k codec
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The datacenter_2k configuration (``IDN_CFG_DATACENTER_2K``: 2 KiB sectors over GF(2^15),
``t`` from 4 to 72, eight channels of eight PHY beats per cycle) reads up to 64 B per cycle
from flash. The codec is sized so that every stage keeps that rate at ``t = 72``, the
slowest ``t`` for every stage:

* Sectors per cycle. At ``t = 72`` a sector area is ``A = 2048 + 8 + ceil(15 * 72 / 8) =
  2,191`` bytes (``n' = 17,528`` bits), so the full read rate brings one sector per
  ``2191 / 64 = 34.2`` cycles (at ``t = 4``, 2,064 bytes: one per 32.3 cycles).
* Lanes. A 64-bit lane decodes a sector in ``ceil(A / 8) = 274`` cycles at ``t = 72``;
  eight lanes (``NUM_LANES = 8``) take one sector per 34.25 cycles, 64 B per cycle. The
  message is 257 blocks, so the encode side's parity wave (127 cycles at ``t = 72``) ends
  inside the next sector's message (lane chapter).
* Solvers. A solver of ``W`` PEs takes ``t ceil((t+1)/W)`` iteration cycles plus a load
  and an output cycle per sector. With ``W = 37`` (two passes at ``t = 72``) that is 146
  cycles (145 from the accepting edge to the result, ``kes_2k``), so ``146 / 34.25 = 4.3``
  sectors are in the solvers at once when every sector has errors: five solvers
  (``NUM_SOLVERS = 5``, one sector per 29.2 cycles; at ``t = 40``, 81 cycles, one per 16).
  One pass per iteration (``W = 73``, 74 cycles) would need three solvers, 219 PEs against
  185; fewer than 37 PEs would need three passes, which the configuration check refuses
  (two cycles per iteration at most). Every PE has four GF(2^15) multipliers, so five
  solvers of 37 PEs are the smaller pool.
* Chien engines. One per lane, 64 positions per cycle over the shortened length only:
  ``B = ceil(n' / 64) = 274`` cycles at ``t = 72`` (the full length ``2^15 - 1`` would take
  512), plus 3 to the first block. For every ``t`` a sector takes the same ``B`` cycles in
  its Chien engine as in its lane, and an engine takes its next locator in its last search
  cycle, so eight engines keep up with eight lanes.
* Correction. One read-modify-write port, two port cycles per buffer word with errors
  (35 words in a slot at ``t = 72``). At ``t = 40`` with 20 random errors (34 words) a
  sector touches about 15 words, 30 port cycles per 33.3-cycle sector time. At ``t = 72``
  with 40 random errors (the specification's cache-read condition of this configuration)
  it touches about 24 words, 48 port cycles per 34.25: the port then limits the decode
  rate to about 70% of the full read rate. This is not fixed in this version: test
  ``codec_tput_t72_2k`` measures it (below) and is a listed known issue. A second buffer
  port for the correction unit, or corrections written through the lanes' ports (at full
  rate a lane's port carries one read per eight cycles), would remove the limit.

Measured by the codec bench in the datacenter_2k configuration (this version's RTL):

================================================  ========  ======  =====================
Figure                                            measured  target  test
================================================  ========  ======  =====================
latency, ``t = 72`` with 72 errors                515       560     ``codec_latency_2k``
latency, clean sector, worst of the vector ``t``  24        24      ``codec_latency_2k``
lane rate, ``t = 40`` with 20 errors              64.00     64      ``codec_tput_2k``
lane rate, ``t = 72`` with 40 errors              45.80     64      ``codec_tput_t72_2k``
================================================  ========  ======  =====================

The lane rates are bits per cycle per lane as defined in the codec test plan (the smaller of
the lanes' read rates and the result rate). At ``t = 72`` with 72 errors nearly every one of
the 35 words of the area holds an error, and the 515 cycles are about 18 (lane) + 146
(solver) + 277 (search) + 74 (queue, read-modify-write of up to 35 words and output); the
clean figure is the lane's, as in the datacenter configuration. The zero-bit count field
``IDN_ZCNT_W`` (14 bits, shared with the PHY adapter and register ``ERASED_THRESH``) holds
at most 16,383, below the 17,528 bits of a 2 KiB area at ``t = 72``: the field must widen to
15 bits before the datacenter_2k top is built, or a sector with more than 16,383 zero bits
would be counted modulo 16,384. The codec compares the count it is given with the threshold
and does not depend on the width otherwise.

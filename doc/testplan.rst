Test plan
=========

The tests are written from this specification. Expected values come from the
transaction-level reference model, from models of the specification written by the test
writers (NAND die and PHY, AXI memory, buffer), or from an independent implementation: the
galois package's BCH class, with the project's primitive polynomials, produces the
fixed-seed codewords, syndromes, locators and decode verdicts in ``dv/tests/cases``. No
expected value is taken from the RTL.

Every test runs under Verilator with assertions on, from a random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``), on fixed seeds,
with a cycle watchdog that fails the test. ``make test`` runs the list in
``dv/tests.txt``; tests listed in ``dv/known_issues.txt`` run and are reported without
failing the target.

Levels
------

* Common cells: one bench per cell (FIFOs with back-pressure and reset in mid-traffic,
  asynchronous FIFO at a 2.0/2.5 ns clock ratio in both directions, synchronizers,
  arbiters with fairness checks, credit counter, RAM wrappers).
* Formal (``make formal``, part of CI): SymbiYosys proves the synchronous FIFO, the
  round-robin and weighted round-robin arbiters, the credit counter, the one-hot encoder,
  the asynchronous FIFO's pointers and flags, the buffer manager's reservation grant and
  free-list counts and the retry request port's per-die queues, in small configurations
  (common cells chapter, buffer manager and die scheduler chapters: Formal proof); the same
  properties are concurrent assertions run in Verilator in every test.
* Codec (the hardest unit, with its own bench): encoder parity, CRC and address tag bit for
  bit against galois at t = 4, 17, 40, 72 over GF(2^14) and t = 4, 8 over GF(2^13);
  syndromes, locators, error positions, corrected output and failure verdicts; t changing
  on every back-to-back sector while earlier ones are in the solvers; random traffic with
  back-pressure on every output; reset under traffic; latency and throughput in cycles.
* Buffer manager: reservation order and quota, free-list integrity, bank arbitration under
  all clients, data integrity.
* Die scheduler: same-block order, two-plane merge, read priority (bounded by the die's
  turn) and suspend, credits, retry exclusivity, timeout and channel reset.
* Channel (sequencer and PHY adapter) with the NAND PHY and die models: every operation
  kind, column changes, scrambler round trip, status fail, timeout and reset (also in the
  wait inside a two-plane start, and at a program's or an erase's confirm), suspend only
  while R/B# shows the busy phase, credits under a slow receive side, decode job queue room
  for an aborted read's dropped jobs, DQ-busy fraction.
* AXI master and front end: ID pools, 4 KiB and 256-beat splitting, out-of-order
  responses, errors; weighted round-robin, prefetch, tag busy, invalid fields, completion
  ring wrap and phase, completion-ring-full back-pressure.
* Top level: class-based environment with the AXI memory model (random or fixed latency,
  back-pressure, out-of-order responses, injected SLVERR/DECERR), APB agent and register
  layer, firmware model (rings, doorbells, completion reaping by phase, interrupts,
  aborts), one NAND PHY and die model set per channel, the reference model and an
  end-to-end scoreboard checking every byte written to host memory, every completion and
  the ordering rules.

Copyback: front-end, recovery-engine and DMA benches
----------------------------------------------------

Unit tests of copyback (copyback chapter, Front end, Recovery engine, DMA and Verification),
written from that chapter, the interface chapter's opcode 12 and the contracts of each
unit's chapter; expected values come from each bench's model of those chapters. Each runs
directed phases and random phases on a fixed seed, with the bench's back-pressure and its
cycle watchdog. The scheduler bench's copyback tests are in the NAND test plan, the
top-level ones in the top-level test plan.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test: configuration, list
     - What it checks
   * - | ``fe_cb_boot``: boot, make test
       | ``fe_cb_dc``: datacenter, make test
     - ``tb_idn_fe`` (``tb_fe_cb_test``). Every invalid rule of opcode 12 (source die,
       reserved header bits, plane mask zero or beyond the planes, source ``t`` low and high,
       sector mask zero, outside its planes or beyond ``SPP``, source page, byte 15, and on
       ``idn_cb_dst_t`` die, ``t``, page, bytes 17 and 23, any of bytes 24..63; in boot a tag
       out of range), three times each among valid copybacks: ``INVALID`` with every other
       field zero, never sent to a die. Every copyback command against the reference decode
       (kind ``COPYBACK``, source fields, ``dst_die``, ``dst_block``, ``dst_page``,
       ``dst_t``) and zero destination fields on every other kind; no command in the cycle
       after a copyback. The scheduler stub enters a copyback on both dies (twice on one
       die) and fails a copyback sent without both credits. Credit hold, directed: a
       copyback from a full die to an empty one holds, and another ring gets exactly
       ``DIE_Q_DEPTH - 1`` credits of the empty die; a second waiting copyback holds
       nothing (copybacks of another ring take all ``DIE_Q_DEPTH`` credits of its
       destination). Bound (front-end chapter, Die credits and the copyback credit hold): a
       copyback of ring 0 (weight 1) with both die queues full while rings of weight 8 keep
       posting to its destination die, served once every few cycles, released together or
       its source die up to 350 cycles later, on another channel, the same channel and one
       die: on ``cmd_o`` at most ``D = 1 + (2 + 24) * (BPD + 5) + XCTX`` cycles (161
       datacenter, 340 boot) after its last needed credit is back. Charge: a program bucket
       of burst 3.5 ``NODATA_CHARGE`` at rate zero lets exactly four full-page copybacks
       through; a read bucket at zero passes three copybacks and then one read. Completion
       events count copybacks (and invalid ones) in class program. Reset with copybacks in
       flight and the hold recorded: after it another ring takes all ``DIE_Q_DEPTH``
       credits of the former holder's destination die. Then 500 random descriptors, 40%
       copybacks, 25% invalid, on four rings.
   * - | ``rec_cb_boot``: boot, make test
       | ``rec_cb_dc``: datacenter, make test
     - ``tb_idn_rec`` (``rec_test_cb``), one flow per copyback against a model of the
       Recovery engine section: no delivery and no free for any sector result of a
       copyback (repeated results included); every retry request with the whole sector
       mask and entry ``first + attempt``; an erased source sector fails without retry
       (also on a retry attempt); the outcome on ``cb_o`` exactly once with its ``ok``, only
       after the attempt's last result, none when the read entry is cut while queued; the
       done request with restore after any retry, none after a timeout; the release of a
       stopped copyback only after its program half ended; the completion withheld until
       the DMA's answer, the program half's end, the restore's end and ``RELEASED``, each
       in random order; status, ``result``, ``erased_mask``, ``retries`` and the corrected
       bits of the last attempt for every row of the Error cases table (uncorrectable after
       retries or without retry, erased, source timeout before and after data, aborts
       before, during and after the read's results, cut while queued, abort during the
       re-encode, abort with the program ready, destination status failure on one and two
       planes, destination timeout, channel reset after issue) and the ``OK`` paths; the
       die timeout log with the source or destination die. A reset with one copyback
       waiting for the DMA's answer and one in the middle of its read: nothing of them comes
       out after it, and new copybacks of the same tags run as the model says. Then 48
       random flows, four at once on four dies, one in five a plain read (delivered and
       completed as before).
   * - | ``dma_cb_boot``: boot, make test
       | ``dma_cb_dc``: datacenter, make test
     - ``tb_idn_dma`` (``dma_test_cb`` and the scoreboard). Re-encode fetches (full two-plane
       page at ``T_MAX``, one sector at ``T_MIN``, the last sector of plane 1, random): no
       AXI read, no scatter-list lookup, no buffer write; one encode job per selected
       sector with the fetch's ``t`` and ``idn_make_atag`` of its die, block, page and dense
       sector; ``prog_ready`` and ``PROG_READY`` only after the last ``enc_done``; no free.
       Discard fetches: no encode job, the whole chain freed with ``prog = 1`` from its
       head, then ``DRAINED`` and ``prog_ready`` with err. Aborts during the re-encode (slow
       codec): no encode job presented after the abort, the chain freed only once every
       accepted job is done, ``DRAINED`` and ``prog_ready`` with err, no ``PROG_READY``. A
       fetch of a tag aborted before it was presented starts in error. Then 50 random
       fetches (half copyback, a fifth of those discards) among host programs and
       deliveries, with aborts and random back-pressure; a reset under such traffic, then
       clean traffic with copybacks.

Run on this version, each test in both configurations (``bash dv/scripts/run_tests.sh`` on
the ``fe_*``, ``dma_*`` and ``rec_*`` lines of ``dv/tests.txt`` of ``tb_idn_fe``,
``tb_idn_dma`` and ``tb_idn_rec``, 82 tests): the six copyback tests pass; every other test
of the three benches passes except ``dma_xor_err_boot``, which fails in the same way on the
version before the copyback changes (DMA chapter, Verification status). Measured: in
``fe_cb`` the copyback was on ``cmd_o`` at most 112 cycles (datacenter) and 27 cycles
(boot) after its last needed credit was back, against ``D`` = 161 and 340.

Copies of the RTL with a planted bug (deliberate test bugs, not in the product; one at a
time, in a scratch copy) were run on these tests in both configurations, and each failed
them: the credit hold never recorded and the holder's need ignored (``fe_cb``: the held
die's credits taken by another ring); a copyback charged its sectors instead of
``NODATA_CHARGE`` (``fe_cb``: one copyback through the program bucket instead of four); the
destination byte 23 not checked (``fe_cb``: an invalid descriptor sent to a die); a retry
request with the failed mask only and an erased sector retried (``rec_cb``: the retry mask,
no outcome); a copyback completed without the DMA's answer (``rec_cb``: completion before
it); a re-encode sector waiting for the encode job register not dropped at an abort
(``dma_cb``: an encode job presented after the abort).

XOR program side: DMA stream 0, parity fill and context read selector
----------------------------------------------------------------------

A unit bench of the program side of XOR parity (``dv/xprog``, top ``tb_idn_xprog``), written
from the DMA chapter (Program fetch: entries, data, errors and abort, XOR stream 0 and the
parity fill; Stop state and release) and the XOR engine chapter (Ports, Sweeps, Integration:
accumulates on programs, parity program, deadlock argument). The cluster is ``idn_dma`` (its
program path holds ``idn_dma_prog_xstr`` and ``idn_dma_prog_xfill``) with ``idn_xor_rdsel``
between its context read port, a model of the read-out unit and a model of the engine; the
delivery path carries only releases and its AXI write, buffer read and stream-1 outputs must
stay idle. Models: the AXI read client (random latency, interleaved beats, error units), the
buffer's write, next-slot and free ports, the codec, the front end (scatter lists, aborts,
the acceptance snoop), the scheduler and recovery engine (fetches, events, the release of a
tag that ended in error before its reuse), the engine (stream 0, context reads, one read-out
at a time in the order taken, ``CW`` beats or one poisoned beat, each read-out with its own
image) and the read-out unit (its reads and beats). Every ready into the cluster has random
back-pressure and every input random gaps; reset from a random initial state, fixed seeds,
a cycle watchdog.

The scoreboard samples every port once per cycle and checks: each slot word written once, at
its sector's slot and word, with the host word of its scatter-list offset (plain and
accumulating programs) or the context word of the read-out the parity program claimed (its
first word names it), in context order; no AXI read for a parity program; stream 0 equal,
word for word and in order, to the slot writes of accumulating programs (context, dense
sector, word, data), ``last`` on the final word of a program not in error and never twice; a
failed accumulate without its last word poisons its context (no ``cancel``) before its end
word (zero data, ``last``) reaches the engine and before it retires, counted per context;
the words reserved by the accumulating sectors started (a read presented) and not yet taken
by the engine within the FIFO's eight sectors; no read request, and for a parity program no
new sector, more than three cycles after an abort or error mark (a read error marks its
program when the error beat is written into its slot); the outcome of every program
(``prog_ready`` and its error flag, ``PROG_READY`` or ``AXI_ERR`` / ``XOR_POISON`` then
``DRAINED``, every slot of a failed program freed once with ``prog``, encode jobs only for
whole sectors with the fetch's ``t`` and address tag); at the selector a context read taken
from exactly one requester, held until taken, at most ``DEPTH`` (4) outstanding, each
read-out beat routed to the requester of its read and its ready from that requester, a
requester never passed over twice while it waits, the fill's next read only after its
previous read-out ended, and every read-out of the fill claimed by a parity program but for
those of parity programs that ended in error.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test: configuration, list
     - What it checks
   * - | ``xprog_acc_dc``: datacenter, make test
       | ``xprog_acc_boot``: boot, make test
     - 40 programs, 70% accumulating, random masks and scatter lists (one to eight segments,
       some across 4 KiB), no error: the slot, stream and credit checks.
   * - | ``xprog_par_dc``, ``xprog_par_boot``
     - 40 programs (40% parity, 40% accumulating), read-out unit traffic on the selector,
       contexts of the engine model poisoned at random: parity programs filled from their
       read-out or ended with ``XOR_POISON``, ``DRAINED`` and no data moved.
   * - | ``xprog_abort_dc``, ``xprog_abort_boot``
     - Directed, one program at a time, for accumulating and parity programs, three times
       each: an abort before the fetch (tag stopped), in the fetch's acceptance cycle, in the
       cycle its first AXI read (parity: its context read) is taken, after a random number
       of its words, after its last word (encode done held back), each followed by a clean
       program of the same kind; AXI errors on the first, a middle and the last word; then
       30 programs with random aborts and errors.
   * - | ``xprog_credit_dc``, ``xprog_credit_boot``
     - Stream 0 stalled while accumulating programs queue: the reserved words must reach the
       FIFO's eight sectors (128 words datacenter, 512 boot) and no more; then 20 short
       stalls among 30 programs.
   * - | ``xprog_reset_dc``, ``xprog_reset_boot``
     - Reset twice under traffic of every kind (the scoreboard drops what was in flight,
       no valid output during reset), then 20 programs.
   * - | ``xprog_random_dc``, ``xprog_random_boot``
     - 60 programs of all kinds, random back-pressure per seed, AXI errors, random aborts,
       poisoned contexts, read-out unit traffic.
   * - | ``xprog_rdsel_fair_dc``, ``xprog_rdsel_fair_boot``
     - The selector contended: the read-out unit requesting again as soon as its read-out
       ends (one outstanding, as it runs), 60 programs (80% parity), the engine's read port
       at 85% back-pressure: both requesters waiting in the same cycles (counted, must
       occur), round robin, routing.
   * - | ``xprog_rdsel_dc``, ``xprog_rdsel_boot``
     - The same with the read-out unit model keeping up to four reads outstanding, so that
       with the fill's the selector's owner FIFO fills: no read may be taken beyond
       ``DEPTH``, and the selector presents a request exactly while a requester waits and
       fewer than ``DEPTH`` reads are outstanding.

Found by these tests: ``idn_xor_rdsel`` takes a context read while ``DEPTH`` reads are taken
and not yet read out (``rd_ready_o`` is the grant and the port's ready, without the owner
FIFO's room): the fifth read's requester index is lost (``a_own_room`` fails, cycle 296 of
``xprog_rdsel_dc``, 69 of ``xprog_rdsel_boot``). With the read-out unit's one read-out at a
time and the fill's one, at most two reads are outstanding in the block today, so the fault
is not reached at the top. Fixed: a request now waits while the owner FIFO is full (its
valid and the requesters' ready are gated by the FIFO's room); the scoreboard's rule that the
selector's request follows its requesters was written before the fix and now also requires
that room. Both tests pass on the fixed selector (two jobs, both configurations).

Run on this version (``bash dv/scripts/run_tests.sh`` on the ``xprog_*`` and ``dma_*`` lines
of ``dv/tests.txt``, 53 tests, two jobs, both configurations), on the RTL of the main line
and again with the XOR program side's abort and poison rules merged: each time 51 pass and
``xprog_rdsel_dc`` and ``xprog_rdsel_boot`` fail as listed. Measured (datacenter / boot, with
the rules merged): ``xprog_abort`` 93 programs, 39 / 42 aborts, 18 / 23 failed accumulates
ended by poison and end word; ``xprog_credit`` 128 / 512 stream-0 words reserved at most
(the FIFO's eight sectors); ``xprog_par`` 14 / 10 fills, 8 / 1 parity programs ended in
error; ``xprog_rdsel_fair`` 23 / 9 cycles with both requesters waiting, none passed over
more than once.

Limitations: the program path's poison port is ready in every cycle (the delivery path sends
no poison here), so the order of a failed accumulate's poison and its end word under a
delivery poison is not exercised; poisons and end words name only their context and are
checked by counts per context; an abort after a program's last word accepts a poison or
none (the rule is the recovery engine's and the front end's); the credit check sees a
sector's reservation from its first read request, not from the issuer's state.

Copies of the RTL with a planted bug (in a scratch copy of the RTL before the abort and poison
rules were merged, one at a time, datacenter): a
sector started with half a sector of stream-0 room (``xprog_credit``, ``xprog_acc``: the
stream's ``a_xcred_range``), ``last`` on the final word of a program in error
(``xprog_abort``: stream word with ``last``), the selector's beat ready taken from the fill
whatever the owner (``xprog_par``, ``xprog_rdsel``: routing), every context sector taken as
selected by the fill (``xprog_par``, ``xprog_random``: cycle watchdog), a poisoned beat not
putting its parity program in error (``xprog_par``: ``prog_ready`` without error) and the
selector's arbiter never acknowledged (``xprog_par``, ``xprog_rdsel``: ``a_req_held`` of
the arbiter): each failed. The end word pushed without waiting for the poison was not
caught (equivalent here: the poison is taken in the cycle it is presented).

DMA bench, ``dma_random`` with a shifted random stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dma_random_s2_shift_dc`` is ``dma_random_s2_dc``'s seed with its random stream shifted by
four draws (``+rand_skip=4``); ``dma_random_s3_dc`` and ``dma_random_s4_dc`` are seeds 129 and
12, found by a sweep of seeds 1 to 150 (five of them failed: 12, 94, 129, 138, 143). All
failed on the bench, not on the RTL: the scoreboard took a program's error mark from the
cycle an AXI beat with ``err`` was handed to the DMA, but the landing path writes a beat into
its slot through a register and a FIFO (DMA chapter, Program fetch, Data) and the error takes
effect with that write, later while the buffer write port is back-pressured. In the shifted
run the error beat came at cycle 17159 and was written into its slot at 17176; a read
request presented at 17169, before the mark, was reported as a piece after the error;
seed 129 gave an encode job to a sector that landed between its program's error beat and
that beat's write (the chapter gives such a sector its job). The scoreboard now sets the mark
at the error beat's buffer write; the three tests fail before the change and pass after it,
with every other ``dma_*`` line.

Corner cases
------------

================================================  ======================================
Case                                              Where
================================================  ======================================
t and t+1 errors, errors in parity and in the     codec bench, top_ecc_*, top_tplus1_*
last partial block; t+1 never delivered as clean
t changing between back-to-back sectors while     codec bench, top_tswitch_*
earlier sectors are in the solvers
a read that suspends a program, with a die        scheduler test, top_timeout_susp_*
timeout landing at the same moment
a die busy after the first plane's confirm of a   chan_tmo_plane, top_plane_tmo_*
two-plane read or program
a channel reset at a program's or an erase's      chan_reset_confirm, rec_abort_cut,
confirm, the operation aborted or not             rec_abort_erase, top_abort_cut_*
reads of a die overtaking its ready programs and  sched_hot_*, top_read_hot_* (programs
an erase                                          only)
SLVERR during a retry                             top_retry_slverr_*
an abort mid data-out                             channel test, top_abort_mid_*
a delivery of a stopped tag accepted in the       dma_drain_edge_*
retire cycle of the tag's last entry in error,
one cycle before and one after (one DRAINED per
error episode; write error and abort); another
tag's delivery in that cycle inherits nothing
erased page                                       codec bench, top level
program and erase status fail                     channel test, top level
a program status failure in the middle of a       channel test, top_multi_*,
cache program chain                               top_cache_fail_*
weighted ring shares with every ring backlogged   front-end test, top_wrr_*
bandwidth regulators: saturation, no wrap,        fe_bkt_*, fe_reg_*, top_regulator_*
rate, burst and enable changed while running
register reset values before any write            top_regs_reset_*
completion ring full                              front-end test
================================================  ======================================

Cover points
------------

Operation kinds (all ten opcodes); t values (4, 17, 40, 72 and random); error count per
sector (0, 1, t/2, t, t+1); planes (one, two, merged); rings (0..3) and their weights;
status codes (all nine); retry depth (0, 1, exhausted); abort points (queued, data out,
codec, delivery); AXI responses (OKAY, SLVERR, DECERR on read and write); completion ring
wrap; buffer quota reached.

The top-level covergroups (the top-level test plan, environment) are sampled by the
top-level tests of both configurations. ``make test`` prints a cover summary per
configuration, and ``make coverage`` names every bin not hit with its reason; the unit
benches have no covergroups.

Code coverage
-------------

Target: 90% of the RTL's lines and 90% of its branches (``COV_MIN``, default 90, of
``make coverage``), with every exclusion and its reason in ``dv/coverage_exclusions.txt``.

* Instrumentation: ``make test`` builds every bench once with Verilator's
  ``--coverage-line`` and ``--coverage-user``; ``dv/scripts/cov_scope.vlt`` turns the line
  coverage off for the testbench and the Verilator library, so only ``rtl/`` carries
  points. Each test writes its data file (``logs/<name>.cov.dat`` in the run folder).
  ``IDN_COVERAGE=0`` builds without instrumentation (``make coverage`` then fails).
* ``make coverage`` (run after ``make test``) builds and runs nothing: it merges the data
  files of the ``make test`` run (``verilator_coverage --write``) and reports lines and
  branches per unit (``rtl/<unit>``) and in total, each against the target with MET or
  MISSED, then the covergroup bins per configuration. It writes ``coverage/merged.dat``,
  ``coverage/report.txt`` and ``coverage/misses.txt`` (every line and branch not hit) in
  the run folder. It fails when a test of ``dv/tests.txt`` did not run, a test has no data
  file, a bench was built without instrumentation, a record or exclusion does not parse, a
  bin not hit has no reason, or a target is missed (after printing the whole report).
* A source point counts once over both configurations and all benches: it is hit when any
  bench, instance or parameter specialization of its module executed it.
* Line: an RTL source line that Verilator attributes to a coverage point (the statements of
  a process or function body, of an if, else or else-if arm, of a case item, or the line of
  a ``?:``); hit when at least one point attributed to it executed.
* Branch: one arm of a decision: the if arm and the else arm of every procedural ``if``
  (the else arm also when none is written), each case item (a missing default has no
  point), and both arms of every ``?:`` in a procedural or continuous assignment; hit when
  executed at least once. Expression (condition), toggle and FSM coverage are not measured.
* Exclusions (``dv/coverage_exclusions.txt``): the simulation-only blocks inside
  ```ifndef SYNTHESIS`` (assertions, their helper registers, RAM macro models), and the
  constant functions that are called only in ``localparam`` initializers (the compiler
  evaluates them; no run-time code executes them). The generated constant tables are
  ``localparam`` values and carry no point. Nothing else is excluded: an unreachable
  ``default`` or a saturation arm stays in the figures as a miss.

Acceptance measurements
-----------------------

Datacenter, t = 40 unless noted. Each is measured by a named test in cycles and reported by
it; the README gives each figure with the make target that measured it.

1. Two-plane 16 KiB cache reads across all 32 dies, die tR 4,000 cycles, 20 random bit
   errors per sector, fixed 100-cycle AXI latency: corrected bytes written to host memory
   per cycle in the steady window (the middle half of the data), at least 26 bytes per
   cycle; the whole run (first doorbell to last completion) is printed.
2. Random 4 KiB reads, one per die (one read outstanding per die, posted again as it
   completes), of pages programmed with data at t = 40, die tR 4,000 cycles, fixed
   100-cycle AXI latency: each channel's DQ-busy counter over a 20,000-cycle window in
   steady state, at least 80% for every channel.
3. t = 72 with 72 errors: cycles from the last codeword beat into the lane to the sector
   result, at most 400; a clean sector at most 24.
4. Sequential two-plane programs, tPROG 12,000 cycles: bytes read from AXI divided by the
   cycles of the measurement window, at least 24 bytes per cycle.

Mutants
-------

``make mutants`` runs 30 one-line RTL faults: deliberate test bugs, each applied to a copy of
the repository's files in the build folder, never to the product, which has no switch for
them. ``dv/mutants/mutants.txt`` holds them, one record each: the file, the old text (which
must occur exactly once in it), the new text and the unit test that must catch it; its header
gives the draw and the lines drawn but not used. ``dv/mutants/run_mutants.sh`` applies each
fault to its copy, builds the test's bench with the build line of ``make test`` (boot
configuration for every row: each drawn line exists there), and runs the test, JOBS mutants
at a time (``MUTANT_JOBS``, default all cores), with one cache of the Verilator run-time
objects for all copies.

Draw. The candidates are the logic lines of ``rtl/`` (``run_mutants.sh --candidates``: no
generated table, no ``idn_pkg.sv``, no comment, declaration, parameter or port list,
instance connection, elaboration check, and nothing under an ``ifdef``/``ifndef``, which
excludes the simulation-only assertion blocks), 5,455 lines when drawn. 80 were drawn once
with ``shuf -n 80 --random-source=<(yes 20261219)`` and taken in draw order until 15 control
lines (state machines, handshakes, counters, arbitration, selection) and 15 others had a
fault: draws 1 to 41 were used, 11 of them skipped (seven lines whose text occurs more than
once in their file, so that no unique text match places a fault on them; a declaration that
the filter let through; a case selector with no one-line fault; a default assignment masked
by the field assignments after it; a line of the flat top wrapper, which no bench
instantiates). Each fault is a plausible slip: an inverted condition, an off-by-one, a wrong
index, state or pipeline stage, a dropped term, swapped operands or a wrong reset value.

Verdicts. Killed: the test built and then failed by its own check, an assertion or its cycle
watchdog. A build error, a crash without a failure message or the wall-clock limit
(``IDN_MUTANT_TIMEOUT``, 900 s a test) is no kill and fails the target. A survivor gets a
stronger test, or an eqy proof (a row with ``proof:`` runs eqy, gold the product, gate the
copy, instead of a test), or is one of at most two waived rows with the reason in the table.

Tests added for survivors, written from the specification:

* ``rec_cbits_boot``, ``rec_cbits_dc``: a completion's corrected-bit total and maximum over
  several sectors of two interleaved reads, and zero again for the next command of the tag
  (the interface chapter's completion fields). The existing tests had at most one corrected
  sector per command.
* ``sched_mw_boot``, ``sched_mw_dc``: eight rounds of two single-plane programs of one die on
  the two planes of one page; the first whose data is ready must wait for the other while its
  data is still being fetched, and each round must issue one merged program (the scheduler
  chapter's dispatch rule).
* The AXI write client of the AXI benches now also checks that no byte of its region was
  written with its strobe low (it compared only the strobed bytes).

Two survivors were caught by other tests already in the list (``axi_master_pool_boot``,
``buf_banks_boot``), which their rows name. One mutant (m01, a decode job's slot field for the
word's, which the receive path drives from the same value) is proved equivalent by eqy on
``idn_eqy_phy``, the PHY adapter with the boot configuration's types and every port brought
out. Two are waived, each with its reason: m11 (the read-modify-write hazard term of the
correction unit) and m28 (a retry condition of the recovery engine); both differ from the
product only on inputs that the interface rules exclude, which no test may drive and eqy
cannot rule out, and neither is proved.

The four faults planted by hand before the draw (rows p1 to p4: two bits of generated
tables, which the draw excludes, a CAM hold term of the scheduler, the completion push of the
recovery engine) are rows of the same table, run by ``make mutants`` with the drawn rows and
not counted among the 30; p1 runs on the datacenter lane bench, the smallest that has the
GF(2^14) tables. All four killed (``IDN_MUTANTS="p1 p2 p3 p4"`` on the runner: 73 s wall at
two jobs, 149 CPU-seconds).

Rows are never redrawn. A row leaves the table only when it no longer builds or its line is
gone from the RTL (the table's header lists such rows with the reason); rows to replace them,
or any later rows, are drawn by ``dv/mutants/draw.sh SEED N``: shuf over the candidates of the
current commit, the fault of the first operator of a fixed list that applies to the line
(equality and inequality inverted, ``&&`` and ``||`` swapped, bounds off by one, increment and
decrement swapped, a negation dropped, a constant bit flipped, bitwise operators swapped, a
condition inverted, a value stuck at zero), the two classes kept within one row of each other
and the test of the line's unit from ``dv/mutants/unit_tests.txt``; the rows are committed
before any run.

Last run of ``make mutants`` on this version (in a ``.ci/run`` rehearsal, 8 jobs, on a
shared machine): 34 rows, 30 killed, m01 proved equivalent, m11 and m28 waived, m14 a
survivor listed as a known issue (the codec lanes' three-entry job queue, back in this
version, masks it: ``codec_reset_boot`` passes with it; not analysed further), none failing;
149 s wall, 723 CPU-seconds.

m14 since: with ``run_q`` reset to 1 the codec's dispatcher takes a job offered while the
reset is applied (the job is lost with the reset), against the codec chapter (Dispatch: no job
is taken while the reset is applied). ``codec_reset_boot`` offers no job then: its drivers
lower valid while the reset is applied, so only a job already waiting at the falling edge that
applies the reset is offered at the first rising edge of it. A probe of the codec's job ports
in a scratch copy with the mutant saw no job offered at any rising edge while the reset was
applied, in either configuration: with three job entries per lane no job was waiting for the
codec at either reset. With ``IDN_LANE_JQ`` set to 2 in that copy, ``codec_reset_boot`` fails
again: a decode job waiting at the second reset is offered at its first rising edge, taken,
and never finishes. ``codec_reset_offer`` holds jobs valid through four resets and fails on a ready
while the reset is applied; row m14 names ``codec_reset_offer_boot``, which kills it
(``IDN_MUTANTS=m14 make mutants``, 48 s wall at one job, 25 CPU-seconds); the other rows were
not run again.

XOR engine test plan
====================

The XOR engine bench (``dv/xor``, top ``tb_idn_xor``) is written from the XOR engine
chapter, never from the RTL. Expected values come from its reference model
(``xor_model``): every context as an associative array of words, zero where nothing was
accumulated since the clear, the poison flags (set by reset and the poison port, reset by a
clear) and the outstanding accumulate counts. A stream word is applied to the model at its
handshake with the engine; a read-out is compared with the model at its command's
handshake, beat by beat (header, order, ``last``, data), and its beat count is checked
eight cycles after the last one. The status vector is compared with the model once no
sweep runs. Every test runs in both configurations (``_dc``, ``_boot``) on a fixed seed
under the cycle watchdog (300,000 cycles) and with the engine's assertions.

Classes: ``xor_sb`` (failure and figure lines), ``xor_model``, ``xor_stream`` (one per
stream: queued words in order with random idle cycles, each held until accepted; counts
stalls and the cycles of the first and last handshake), ``xor_ro_sink`` (random
back-pressure on the read-out; a beat with no read-out expected fails), ``xor_test``.

=================  ===========================================================================
Test               What it checks
=================  ===========================================================================
``xor_b2b``        every context cleared by its first accumulate, four member pages each, every
                   sector index, the members alternating between the streams at full rate, so
                   both streams run on the same contexts and sector indices at once; status and
                   read-out of every context
``xor_hazard``     both streams on the same one or two words in the same cycles (200 words
                   each); one stream repeating one word 40 times back to back, then at
                   distances 2, 3 and 4 words; read-out
``xor_bp``         30 % idle cycles on both streams, random words of every context, three rounds,
                   read-out under 50 % back-pressure; accumulates cancelled before their first
                   word: count back to zero, context poisoned
``xor_clear``      clear of an idle context holding data: ``busy`` time between ``CW / 2`` and
                   ``CW / 2 + 6`` cycles, then all zero; clear by the first accumulate of a
                   stripe on a context holding data; stream words held during a clear and
                   accumulated after it
``xor_poison``     poisoned after reset (one poisoned beat, no data); poison during an
                   accumulate (member read uncorrectable) and after one (fetch error); abort by
                   poison with cancel; clear resets the poison (read-out all zero); the next
                   stripe clean
``xor_count``      count up per accumulate, down per last word; a read-out waits while
                   accumulates are open and is taken after the last one; a clear waits for two
                   cancels
``xor_reset``      reset under stream traffic on every context, and during a read-out: status
                   poisoned with count zero, no stray beat, then full accumulates and read-outs
``xor_tput``       one stream at one word per cycle with no stall (two pages: 1,024 words in
                   1,024 cycles), each stream alone, both streams together (at most 2 ``CW`` + 8
                   cycles), read-out of ``CW`` beats within ``CW + 6`` cycles of the handshake
``xor_random``     24 random operations on random contexts: accumulates of member pages with
                   their words in random order (last on the final word sent), with and without
                   clear, partial accumulates aborted by a cancel, poisons, clears and
                   read-outs; 10 and 20 % idle cycles on the streams, 30 % read-out
                   back-pressure; status and read-out of every context at the end
=================  ===========================================================================

Not in the bench: the engine's connection to the DMA, front end, registers and top level;
those are the top-level tests below.

Top level
---------

The top-level XOR tests run in the top-level environment (``tb_idn_top``, top-level test
plan) and are written from the XOR engine chapter (Integration), the descriptor's XOR
control byte and status 9 ``XOR_POISONED`` (interface chapter) and the ``XOR_CTX``
registers and ``IRQ_STATUS.XOR_POISON`` (register chapter), never from the RTL.

Environment support (``dv/env``):

* ``idn_xor_model``: the contexts as a model of their own. Per context the XOR of the
  sector data accumulated since the last clear (dense sector index ``p * SPP + i``), whether
  the content is defined and the poison flag: reset poisons every context and leaves its
  content undefined; a clear (the ``clear`` bit of the first accumulate) zeroes it and
  resets the poison. The reference model applies each command in submission order (the
  tests keep the commands of one context in one ring): an accumulating read adds the
  corrected data of each delivered sector and all ones for an erased one, an accumulate-only
  read the same without host data, an accumulating program its host data; an accumulating
  read that ends uncorrectable, an AXI error on an accumulating program's fetch and an abort
  of an accumulate poison the context. A parity program's page data is the context's
  selected sectors (its flash content is then checked as any program's: data, address tag,
  CRC-32 and BCH parity of its own address); a read-out's host buffer is the context's
  selected sectors; either of a poisoned context completes ``XOR_POISONED`` with nothing
  moved. With every command completed ``XOR_CTX[c]`` reads 0 (idle) or 2 (poisoned), busy
  and count zero; the words of contexts the configuration does not have answer
  ``PSLVERR``.
* The descriptor validity of the reference model has the XOR control byte's rules; an
  accumulate-only read and a parity program have no host buffer: their scatter list (some
  tests give one) is not a buffer, so any AXI access to it is an error. A parity program
  that completes ``XOR_POISONED`` must leave its page erased on the die.
* The firmware's error interrupt handler also records and clears ``XOR_POISON`` (bit 13);
  the XOR tests enable it after clearing it, so an unexpected poison is an unexpected
  error interrupt.
* Test helpers (``idn_test_xor_base``): the XOR control byte, reads, programs and read-outs
  with it, the dies of a stripe, a page made unreadable (``2t + 2`` bit flips in every
  sector through the die model's injection), correctable flips capped at ``t`` per sector,
  ``XOR_CTX`` checks, and the comparison of a rebuilt page with the programmed host data
  bit for bit, computed by the test and not by the model.

A stripe is one page per die: datacenter seven data pages and one parity page, one die per
channel over the eight channels (``top_xor_stripe_all_dc``: 31 and one over the 32 dies);
boot three and one over its four dies. Each test covers one operation group of the
Integration section (rebuild from a firmware-written parity page with accumulate-only reads
and read-out; accumulate on reads; accumulate on programs and parity program; the poison
causes), so that a test needs only the operations it names; the ``_state`` variants
(``+no_ro=1``) check the reads' group through ``XOR_CTX`` alone, for RTL that has
accumulating reads but no read-out, and the ``_ro`` variants (``+no_xprog=1``) leave out
accumulating and parity programs, for RTL that has reads and read-outs but not the program
stream.

The list named in a row (tests.txt) is that of the ``_boot`` test; of the datacenter
variants only ``top_xor_rebuild_dc`` runs in ``make test``, the others in ``make test-long``
(``dv/tests_long.txt``), to keep CI within its time.

==============================  ==============================================================
Test (``_boot``, ``_dc``)       What it checks (list)
==============================  ==============================================================
``top_xor_rebuild``             rebuild from a parity page the firmware wrote (accumulate-only
                                reads, read-out): the parity computed by the test, one data
                                page made unreadable (a plain read completes ``UNCORR``), the
                                survivors with ``t / 2`` flips read with ``xop`` 2 (the first
                                with clear, every other with a scatter list that must stay
                                untouched), the read-out equal bit for bit to the lost page;
                                a partial read-out (one plane, odd sectors); ``XOR_CTX`` after
                                reset (poisoned) and after each of three rounds (tests.txt)
``top_xor_acc_read``            accumulate on reads (``xop`` 1): stripes with one member left
                                erased and ``t / 2`` to ``t`` flips per sector, delivered to
                                host memory as plain reads are; the read-out equal to the XOR
                                of the corrected data with all ones for the erased member;
                                datacenter two stripes on two contexts at once in two rings;
                                a read-out of a sector subset (tests.txt)
``top_xor_parity``              accumulate on programs and parity program: one stripe per
                                context at once (datacenter four on all 32 dies); the parity
                                page on the die against the model, the model against the XOR of
                                the host data computed by the test; the parity page read back
                                and the context read out; two rounds (tests.txt)
``top_xor_parity_wait``         a parity program posted before its accumulates finished: slow
                                host memory, one batch of stripe A, parity A, stripe B on the
                                same context with clear, parity B; both parity pages right;
                                ``XOR_CTX`` sampled while it runs: accumulating with a non-zero
                                count seen, the count never above one stripe (tests.txt)
``top_xor_poison_unc``          poison by an accumulating read (``xop`` 1, then ``xop`` 2)
                                ending ``UNCORR``: read-out and parity program complete
                                ``XOR_POISONED``, nothing written to host memory, the parity
                                page stays erased (checked on the die and by a read),
                                ``XOR_CTX`` poisoned, the error interrupt with ``XOR_POISON``;
                                read-outs after reset poisoned; a clean stripe with clear works
                                again (tests.txt)
``top_xor_poison_axi``          the same for an accumulating program whose host data fetch
                                answers SLVERR (``AXI_ERR``) (tests.txt)
``top_xor_poison_abort``        the same for an accumulating read (``xop`` 1, then 2) queued on
                                a die behind a read with a long tR and aborted by tag
                                (``ABORTED``) (tests.txt)
``top_xor_abort_acc``           abort by tag of an accumulating program (one member of a
                                stripe, its parity program and read-out posted behind it) at
                                four points: queued (its block waits on an erase with a read
                                of the block ahead, so it may not reserve): ``ABORTED``, no
                                AXI read of its host data, its accumulate cancelled so the
                                waiting parity program and read-out complete
                                ``XOR_POISONED``; at the first read request of its fetch:
                                ``ABORTED``, the same; after its data is in (its die erasing)
                                and during its array program: it runs on, ``OK``, the parity
                                page and the read-out exact. After a poison: ``XOR_CTX``
                                poisoned with count zero, ``XOR_POISON`` interrupt, the aborted
                                page and the parity page erased (plain reads); after every
                                point a stripe with clear exact bit for bit (tests.txt)
``top_xor_abort_par``           abort by tag of a parity program: waiting in its aside slot
                                for an accumulate held queued (not yet output by the front
                                end, so by the abort order rule the abort applies to no
                                command: ``OK``, exact); during its fill (``XOR_CTX.busy``
                                seen before and after the abort): ``ABORTED``, its page
                                erased, the context unchanged (read-out and a second parity
                                program exact); after its fill (its die erasing) and during
                                its array program: ``OK``, exact; no poison in any point;
                                then a stripe with clear exact (tests.txt)
``top_xor_invalid``             invalid XOR control bytes complete ``INVALID`` and issue no NAND
                                command: ``xop`` 3, each reserved bit, clear without an
                                accumulate, clear on a parity program, ``xop`` or clear on a
                                read-out, a context the configuration does not have (boot),
                                byte 15 non-zero on erase, raw read, raw program, reset and
                                read status, a read-out with plane or sector mask zero or a
                                short scatter list, an accumulating program with a short
                                scatter list (``+ctx_check=0``: the validity rules alone)
                                (tests.txt)
``top_xor_invalid_ctx``         the same with a context built before them (accumulating reads
                                of two pages, the first with clear) and
                                read out after them: the invalid descriptors (several carry
                                clear) neither cleared nor accumulated; ``XOR_CTX`` idle
                                (tests.txt)
``top_xor_random``              one process per context with random stripes (accumulating
                                programs and parity program with 15 % AXI fetch errors; reads
                                with ``xop`` 1 or 2 per member with flips, erased members and
                                15 % uncorrectable members, then a read-out; rebuilds compared
                                bit for bit), plain traffic beside it, 30 % AXI back-pressure
                                (tests.txt)
``top_xor_stripe_all``          one stripe over every die: accumulating programs and parity
                                program, one data page made unreadable, rebuilt from all
                                survivors (tests.txt)
``top_xor_acconly_state``       ``top_xor_rebuild`` with ``+no_ro=1``: the accumulate-only
                                reads' group alone (completions, no host access to their
                                scatter lists, ``XOR_CTX`` after reset and after each round);
                                no read-out (tests.txt)
``top_xor_acc_read_state``      ``top_xor_acc_read`` with ``+no_ro=1``: the accumulating reads
                                alone (host data, erased member, ``XOR_CTX``) (tests.txt)
``top_xor_poison_unc_state``    ``top_xor_poison_unc`` with ``+no_ro=1``: the poison by an
                                uncorrectable member read seen through ``XOR_CTX`` and the
                                ``XOR_POISON`` interrupt, reset of the poison by a stripe of
                                accumulating reads with clear (tests.txt)
``top_xor_poison_abort_state``  the same for the abort of a queued accumulating read
                                (tests.txt)
``top_xor_random_state``        ``top_xor_random`` with ``+no_ro=1``: members programmed plainly,
                                random stripes of accumulating and accumulate-only reads with
                                flips, erased and uncorrectable members, ``XOR_CTX`` after each
                                (tests.txt)
``top_xor_poison_unc_ro``       ``top_xor_poison_unc`` with ``+no_xprog=1``: no parity program;
                                the read-out of the poisoned context completes
                                ``XOR_POISONED`` and writes nothing; the clean stripe by
                                accumulating reads with clear and a read-out (tests.txt)
``top_xor_poison_abort_ro``     the same for the abort cause (tests.txt)
``top_xor_random_ro``           ``top_xor_random`` with ``+no_xprog=1``: members and the parity
                                page (the XOR computed by the test) programmed plainly; read
                                stripes with read-outs and rebuilds (tests.txt)
``top_xor_tput_prog_dc``        the program acceptance setup with every program accumulating
                                into the four contexts: at least 24 bytes per cycle taken from
                                AXI, whole run and steady window; read-outs of the four
                                contexts against the model (tests_long.txt)
``top_xor_tput_read_dc``        the read acceptance setup with every read accumulating into the
                                four contexts: at least 26 bytes per cycle delivered (steady
                                window); read-outs against the model (tests_long.txt)
``top_xor_tput_read_state_dc``  the same with ``+no_ro=1``: the figure and ``XOR_CTX``, no
                                read-out (tests_long.txt)
==============================  ==============================================================

Aborts and poisons
~~~~~~~~~~~~~~~~~~

The tests below expect this rule (XOR engine chapter, Integration, Errors; the
architecture's XOR parity across dies, Aborts and failed members), not what an RTL version
does:

* An abort removes a queued command in any phase, the aside slot (a parity program or
  read-out waiting for its context's accumulates) and the scheduler's queue included. A
  parity program or read-out aborted in any phase completes ``ABORTED``, releases every lock
  and count it holds, and leaves its context as it was (neither cleared nor poisoned); if
  data already moved it still completes ``ABORTED``.
* Any accumulate (read or program) whose command completes with a status other than ``OK``
  poisons its context if any of its words reached the context, whatever the phase of the
  abort or error. A parity program or read-out of a poisoned context completes
  ``XOR_POISONED`` and moves no data.
* A poison caused by an accumulate that a waiter waited for reaches the context before the
  waiter reads its first word (the waiter completes ``XOR_POISONED``). A poison never lands
  on a context cleared after its accumulate was issued.

Under this rule a parity program aborted in its aside slot completes ``ABORTED``; the
``wait`` point of ``top_xor_abort_par`` expects ``OK`` there (the abort order rule read as
applying to no command before the front end outputs it), so that point and
``top_xor_abort_aside`` cannot both pass.

Every test runs under the cycle watchdog and the progress limit of the environment (a hang
fails), and its completions, statuses, host buffers and flash pages are checked against the
reference model by the scoreboard; read-outs are also compared bit for bit with the XOR of
the host data, computed by the test.

================================  ============================================================
Test (``_boot``, ``_dc``)         What it checks (list)
================================  ============================================================
``top_xor_abort_sched``           a parity program queued in its die's queue (block waiting on
                                  an erase with a read ahead) holds the context's lock: the
                                  next stripe's accumulates (no clear) and a read-out posted
                                  behind it are not registered (count zero, no AXI read of
                                  their data); aborted: ``ABORTED``, its page erased; then the
                                  accumulates and the read-out complete, the read-out equal to
                                  the XOR of both stripes (context neither cleared nor
                                  poisoned); a fresh stripe after (``+test=xor_abort_rule
                                  +part=sched``)
``top_xor_abort_aside``           a parity program in its aside slot (an accumulate held
                                  queued): ``ABORTED``, page erased, the read-out behind it
                                  exact, no poison (``+part=aside``)
``top_xor_abort_ro_wait``         a read-out in its aside slot: ``ABORTED``, nothing written to
                                  its buffer, a second read-out exact (``+part=ro_wait``)
``top_xor_abort_ro_data``         a read-out aborted after its first host write (AXI writes at
                                  25 % ready, ``XOR_CTX.busy`` seen): ``ABORTED``, no write to
                                  its buffer after its completion, a second read-out exact, no
                                  poison (``+part=ro_data``)
``top_xor_abort_last``            an accumulating program aborted as soon as every read of its
                                  host data is answered (all its bytes requested, no burst of
                                  its buffer left at the bench's AXI memory after its last R
                                  beat), so while the sector of that beat is still encoded
                                  (its encode reads the slot at the lane width after its last
                                  word: 128 core cycles per sector in datacenter, 256 in boot;
                                  datacenter: plain programs on other dies load the encoder)
                                  and before ``PROG_READY`` and its program command; it fails
                                  when the program is done or its command was seen at the
                                  abort: ``ABORTED``, context poisoned, the parity program and
                                  read-out after it ``XOR_POISONED`` with nothing moved, both
                                  pages erased, ``XOR_POISON`` interrupt (``+part=acc_last``)
``top_xor_clear_race``            a one-sector accumulating read that ends in error after its
                                  final sector (its host write answers SLVERR: ``AXI_ERR``; or
                                  it is aborted at its first host write: ``ABORTED``), followed
                                  by the next stripe with clear and its read-out, at gaps of 0
                                  to 1,500 cycles, with and without a read-out of the failed
                                  stripe between them: the waiter ``XOR_POISONED``, the later
                                  stripe never poisoned and exact (32 rounds)
``top_xor_tmo``                   an accumulating read whose die never becomes ready:
                                  ``TIMEOUT``, context poisoned, the read-out behind it
                                  ``XOR_POISONED``, ``CH_RESET`` and ``XOR_POISON``; an
                                  accumulating read of the other die of the channel cut by the
                                  channel reset in its array read (confirm seen twice): ``OK``,
                                  the read-out exact (accumulated once); a stripe over the
                                  timed-out die exact after
``top_xor_reset``                 reset under XOR traffic (read and program stripes on every
                                  context, plain commands beside them, 80 % AXI ready): at a
                                  random moment and during a sweep; after each, ``XOR_CTX``
                                  poisoned with count zero, read-outs ``XOR_POISONED``, a read
                                  stripe and a program stripe with parity program per context
                                  exact
``top_xor_busy``                  ``XOR_CTX`` sampled back to back over the whole test: busy
                                  only inside the window of a clear, read-out or parity fill
                                  of that context, each seen busy, the clear's busy span at
                                  most ``CW / 2 + 16`` cycles, not poisoned during a clear,
                                  idle with count zero during a read-out or fill
================================  ============================================================

Run (``bash dv/scripts/run_tests.sh`` on the boot lines of ``dv/tests.txt``, one boot build
each): on the RTL of this version before the fix of the rule, ``top_xor_clear_race_boot``
(in an earlier form: 28 rounds, the SLVERR cause only; the abort cause was not run on that
RTL), ``top_xor_tmo_boot``, ``top_xor_reset_boot`` and ``top_xor_busy_boot`` pass; the five
abort tests fail: ``top_xor_abort_sched_boot`` hangs (the aborted parity program completes
but the accumulates held behind its lock are never registered: progress limit), the aside,
read-out and read-out-data aborts complete ``OK`` instead of ``ABORTED``, and after the
abort of ``top_xor_abort_last_boot`` (``ABORTED``) the context is not poisoned, so the
parity program and read-out after it complete ``OK``. With the fix of the rule merged (as it
stood at the last merge of this run) all nine pass: ``top_xor_abort_sched_boot``,
``top_xor_abort_aside_boot``, ``top_xor_abort_ro_wait_boot``, ``top_xor_abort_ro_data_boot``,
``top_xor_abort_last_boot``, ``top_xor_clear_race_boot`` (32 rounds, 16 waiters
``XOR_POISONED``), ``top_xor_tmo_boot`` (the cut read's confirm seen twice),
``top_xor_reset_boot`` and ``top_xor_busy_boot`` (the clear busy over at most 252 sampled
cycles). An earlier state of the fix failed ``top_xor_abort_last_boot`` and
``top_xor_tmo_boot``: the poison was in, but only the DMA's poisons reached
``IRQ_STATUS.XOR_POISON``. On the merged fix ``top_xor_abort_par_boot`` fails at its
``wait`` point (``ABORTED`` where it expects ``OK``, as stated above).

The datacenter lines (``_dc``) are in ``dv/tests_long.txt``: their cost was not measured, so
none is in ``dv/tests.txt``. Not run: the datacenter build of this run did not finish in
the time available, so no ``_dc`` line of these tests has been run.

``top_xor_abort_last`` was run with ``bash dv/scripts/run_tests.sh`` on a list of its two
lines and the boot lines of ``top_xor_abort_sched``, ``_aside``, ``_ro_wait`` and
``_ro_data`` (one build of each top, with coverage as make test and make test-long build
them): all six pass. ``top_xor_abort_last_dc`` (make test-long) writes its abort 12 core
cycles after the last read of the program's host data was answered, with 28 of the
program's 32 encode jobs taken by the codec; ``top_xor_abort_last_boot`` (make test) 12
cycles, 5 of 8. The same benches run by hand at two more seeds (``+seed=366`` and ``367`` in
datacenter, ``356`` and ``357`` in boot) pass as well. The other ``_dc`` lines of these
tests were not run with it.

Not checked at the top level: an AXI error on an accumulating read's host write before its
final sector, an abort in the cycle a program's fetch or the context read is taken, an
abort of a parity program whose context is poisoned, and a channel reset of an accumulating
read whose data output had begun.

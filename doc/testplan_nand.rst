Test plan: NAND models and channel tests
========================================

This chapter describes the NAND-side verification models (the PHY model and the die model,
shared by the channel bench and the top-level environment), the channel testbench, each
channel test and the requirement it measures, and the tests of the die scheduler and
recovery engine benches that concern the channel's operations and events (copyback, reads
overtaking a ready program or erase, aborted operations cut by a channel reset). The models
and the tests are written from the specification (chapters "Interfaces" and "Registers"),
not from the RTL.

Models
------

The models live in ``dv/nand``: the package ``idn_nand_pkg`` (one class per included file),
the interface ``idn_phy_if`` and the file list ``dv/nand/nand.f``. The package takes the
configuration from the ``IDN_CFG`` define and declares the configuration-dependent types
once, so a top-level bench instantiates one ``idn_phy_if`` and one ``idn_nand_phy`` per
channel (the constructor takes the channel index; die ``d`` of channel ``c`` has the global
index ``c * DIES_PER_CH + d``).

PHY model (``idn_nand_phy``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Samples ``phy_req_t`` once per core cycle at the falling clock edge (the controller's
registered outputs are stable then) and turns the beats into bus events of the selected
die, in beat order: ``cle`` with one ``we`` beat is a command, ``ale`` with one ``we`` beat
an address cycle, other ``we`` beats are data-in bytes, each ``re`` beat requests one
data-out byte. A byte requested in cycle ``c`` is driven back with ``dq_valid`` in cycle
``c + L``, in request order, in the same beat position; ``L`` is fixed per run between 2
and 8 (chosen from the seed). Bytes whose return cycle has ``dqs_gate`` low are dropped and
reported. ``rb_n`` of each die follows the die's RDY with a random sub-cycle skew; a busy
edge is also delayed by a random 0 .. ``T_WB - 4`` cycles, so a controller that trusts
R/B# before ``T_WB`` sees a stale ready and runs into the die's busy checks.

Checks, each reported as an error with the cycle:

- at most one ``ce_n`` low; a beat only while a chip enable is low; never ``we`` with
  ``re``; never ``cle`` with ``ale``; a command or address cycle carries exactly one ``we``
  beat; ``dq_oe`` with every ``we``; ``dqs_oe`` with every data-in beat; ``dqs_gate`` high
  on every ``re`` cycle and on every return cycle;
- ``T_CS`` chip enable low to the first beat; ``T_CH`` last beat to chip enable high;
  ``T_CA`` between consecutive command/address beats on the bus; ``T_ADL`` last address
  beat to the first data-in beat of that die; ``T_WHR`` last command/address beat of the
  die to every ``re``; ``T_RHW`` return cycle of the last data-out byte to the next ``we``
  on the bus; ``T_CCS`` change-column confirm to every following ``re`` of the die;
  ``T_RR`` the die becoming ready to a data-out request (page data, ID or feature bytes,
  not status); ``T_WB`` a busy-causing command to a status command or a data-out request of
  that die; the first status command after a page read, program or erase confirm no
  earlier than ``POLL_FIRST_R``, ``POLL_FIRST_P`` or ``POLL_FIRST_E``. Values are the ones
  programmed in the test (``idn_ctl_t.tim``).

It counts the cycles with any ``we`` or ``re`` beat (DQ busy) and those with data beats.
``+nand_trace`` prints every command and address cycle. With ``log_en`` set it keeps a bus
log for the tests: every command cycle (die, opcode, cycle) and the first cycle of each
burst of page data out (a burst ends with any write beat or chip enable change). With
``sect_bytes`` set (the sector area of the reads under test) it logs every sector area of
page data output, counted from the first byte of each output: its die and the cycles of
its first and last data-out request beat, so that a test can read a sector's actual output
time on the bus (longer than ``ceil(A / PHY_BEATS)`` cycles when data-out waits for
receive credits) and find the sector in progress at a given cycle.

A die's state lives in its die model, not in the chip enable: a die whose chip enable goes
high during its data output keeps its output mode and column, and takes a change read
column (05h, 06h) after it is selected again, as ONFI's random data output allows; the
commands of another die never reach it.

Die model (``idn_nand_die``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One LUN with two planes, a page register and a cache register per plane, and a sparse
array (pages keyed by block, plane and page; a page never programmed or erased reads as
FFh). The page with spare holds ``SPP * A(T_MAX) + 64`` bytes (18,592 datacenter, 2,196
boot). The opcodes come from a copy of the opcode table (reset values of the
specification; suspend, resume and the read-retry feature address set by the test); the row
is decoded with ``ADDR_FMT.PB``. Busy times ``tR``, ``tPROG``, ``tBERS``, ``tRST``,
``tFEAT``, cache busy times and the suspend latency are parameters in core cycles.

Commands: reset (any time, abandons the operation in progress), read ID (addresses 00h and
20h), read status (status of all planes, FAIL ORed), read status enhanced (status of the
plane of the row), page read, two-plane read (``32h`` queues a plane), sequential and random
cache read (``31h``) and cache read end (``3Fh``), change read column and its enhanced form
(selects the plane), ``00h`` alone returning to data output after a status read, page
program, two-plane program (``11h``), cache program (``15h``), change write column
(``85h`` with two column cycles inside a program's data input: the next bytes go to the
new column, the bytes already input are kept), block erase of one or two planes
(``60h``-row, ``60h``-row, ``D0h``), set and get features, suspend and resume of a program
or erase. Status byte: FAIL, FAILC, CSP, ARDY, RDY, WP#. Program status as the ONFI read
status defines it: FAILC is the result of the program issued before the last one, taken
when the last page moves into the page register (valid with RDY set after a cache program
and after the program that ends a cache chain; 0 after a program that follows no cache
program and after an erase); FAIL is the result of the last program, valid only with ARDY
set, and read as 1 while the array still programs a cache page (RDY set, ARDY clear).
Injection of a program failure per plane (the next N programs) or per page (one program
of a given block, plane and page).

Checks: a command other than reset, status and suspend while RDY is low; a page read,
erase or features command while the array is busy; address cycle counts (2 column + 3 row,
3 row for erase and status enhanced, 1 for ID and features); a confirm without its first
command; a command that cuts an address or data-in sequence; data output outside an output
mode, beyond the page or while busy; a column beyond the page; two-plane commands on one
plane or on different pages; programming a page that is already programmed; program or
erase while suspended; resume with nothing suspended.

Injection: bit errors at a byte column and bit of a stored page, applied when the page is
sensed unless the die's read level (the parameter bytes at the read-retry feature address)
equals the error's clear level; program or erase FAIL on a chosen plane for the next N
operations (the failing plane's page is not written, the block not erased); a hang of the
next read, program, erase or features operation (busy until a reset).

Reference scrambler (``idn_scrambler``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

From the specification's "Scrambler" section: bit ``k`` of the area, bit 7 of each byte
first, XORed with ``s[31]``, then ``s <= {s[30:0], s[31]^s[21]^s[1]^s[0]}``, seeded with
``idn_scr_seed(die, block, page, sector index)``.

Channel testbench
-----------------

``tb_idn_chan`` instantiates ``idn_chan`` with ``CH = 0`` and ``DIES_PER_CH`` die models
behind one PHY model. Around it (``dv/chan``): a buffer-port model (grant with random
back-pressure, read data a fixed number of cycles after the grant, in order; writes only
to slots handed to the channel), a next-slot lookup model answering from chains the test
builds (past the end of a chain it answers a slot of no chain), a free-port sink and a
decode-job sink with random back-pressure. All four check the valid/ready rule (valid and
payload held until ready). The operation driver plays the die scheduler: operations of one
die go in order, at most ``max_out`` outstanding per die (1 unless a test says), slots are
taken from a pool at random and linked into a chain in sector order.

Expected values, all computed from the specification and the die model's array:

- read: the ``k``-th selected sector (increasing sector index, plane 0 first) uses the
  ``k``-th slot of the chain; its slot holds the ``A(t)`` bytes of column ``i * A(t)`` of
  the plane's page as sensed (injected bit errors included), descrambled when
  ``CTRL.SCR_EN`` is set, then zero bytes to the word boundary. Its decode job carries that
  slot, the tag of the sector's plane, the sector index, ``t``, the zero bits of the raw
  area, the address tag ``idn_make_atag(die, block, page, sector index)`` and the channel.
  Slot contents are compared when the job is accepted (the codeword must have landed).
- program: after ``OP_DONE`` the die's page holds, at column ``i * A(t)`` of each selected
  sector, the slot's area bytes scrambled with the sector's seed; every program slot is
  freed once with the program flag.
- events: read ``DATA_DONE`` once (``OP_DONE`` accepted, at most once); program and erase
  ``DATA_DONE`` once (the last confirm, 10h or D0h, issued), then ``OP_DONE`` once with the
  fail planes and the FAIL bit of the injected failures (both checked when the operation
  retires at its ``OP_DONE``; one that timed out is not); reset, read ID, read status, set
  and get features ``OP_DONE`` once, with the ID bytes, status byte or parameter bytes in
  ``result`` (first byte in bits [7:0]); suspend ``SUSPENDED``, resume ``RESUMED``; kind,
  die, planes and tags as in the operation; no ``CUT`` event from a channel.
- during reset: no strobe, every chip enable high, no valid.

A test fails on any model error, on an operation not retired, or on the cycle watchdog
(``+cycles``, 3,000,000 by default). Tests run with fast dies (tR 600, tPROG 1,500, tBERS
2,500 cycles, first polls at half of these) unless noted, register reset values otherwise.

Tests
-----

Each test runs in both configurations (``_dc``, ``_boot`` in ``dv/tests.txt``). For each:
what it covers, then the requirement or specification item it measures.

``nand_model``
  The models alone, through a directed driver: every command, status per plane, bit errors
  and the read level, program and erase failures, cache read, change write column, the
  status after each page of a cache program chain with a failure in its middle (FAILC
  once RDY, FAIL valid with ARDY), suspend and resume, the
  scrambler sequence, and each timing checker (the nine timings and the first poll) firing
  when its programmed value exceeds the driver's gap. Measures: the NAND die models keep
  sparse page arrays, busy timers, injected bit flips and status failures.
``chan_read``
  Whole-page single-plane reads, random t, plane, block and page. Read path, page layout.
``chan_read_2plane``
  Two-plane reads, whole pages and random sector subsets. Two-plane read.
``chan_prog``, ``chan_prog_2plane``
  Whole-page programs, one and two planes, then read-back. Program and two-plane program.
``chan_prog_mask``
  Programs with random sector masks, then read-back. Sector masks of programs.
``chan_prog_holes``
  Programs whose sector masks have holes: with the change write column entry enabled the
  dies receive exactly the selected sectors' bytes and one ``85h`` per run after a plane's
  first, the selected sectors hold their data and every unselected position is still
  erased; with the entry disabled, the holes go out as FFh fills (bytes from the first to
  the last selected sector, no ``85h``); every program read back. Sector masks of
  programs, change write column.
``chan_prog_free``
  Programs one at a time (two-plane and single-plane full pages, random masks with holes,
  with change write column and then FFh fills), a cache chain of four two-plane pages,
  then random programs with buffer and free-port back-pressure: every program slot is
  freed once, after all words of its area were read and after the last word's response;
  without back-pressure, each plane's first slot of two or more is freed before the
  plane's confirm command on the pins (the mean lead is reported). Program slots freed as
  their data leaves the buffer.
``chan_reset_prog``
  A read on die 1 that never ends times out in the middle of a two-plane program's data
  input on die 0: the TIMEOUT falls between the program's first and last data-in beat,
  RESET_DONE comes after its last, the program gets no OP_DONE and at most one DATA_DONE,
  every slot of it is freed exactly once by RESET_DONE; then a program with read-back and
  reads on every die work. Channel reset during a data input.
``chan_reset_pend``
  A read on die 1 that never ends times out while (a) a two-plane program merged from two
  commands waits in die 0's pending register behind a cache program whose cache register
  never becomes free, (b) a program of die 0 is accepted but its start job not granted
  (issued one cycle earlier per try until the PHY model sees none of its data-in bytes
  before the reset; the try is reported) and (c) with three or more dies, a program waits
  for the bus behind another die's two-plane data input: every slot of each flushed
  program is freed exactly once before RESET_DONE, the flushed programs get no event (the
  cache program only its DATA_DONE), then a program with read-back and reads on every die
  work. Fails on the sequencer without the free-only walk (every slot of the flushed
  programs stays held). Slot frees of programs flushed before their data input.
``chan_reset_confirm``
  A channel reset whose flush comes at a program's or an erase's confirm. Die 0's
  issue-to-``DATA_DONE`` latency is first measured with one program and one erase without a
  reset (each with one ``DATA_DONE`` before its ``OP_DONE``); the read limit is set to the
  program's latency plus 3,000 cycles. Each round hangs a one-plane read of die 1 (no end
  after its confirm) and issues on die 0, timed from that read's confirm, a one-plane
  two-sector program (15 rounds), then a one-plane erase (13 rounds), so that the expiry
  comes ``d`` cycles before the operation's ``DATA_DONE`` would: ``d`` = -30, -3, -1, 0 to
  6, 8 and 12, for the program also 20 and half its latency, and last the latency less 10
  (the expiry 10 cycles after the issue). Per round: one TIMEOUT of the read and one
  RESET_DONE; the operation reports at most one ``DATA_DONE``, and one before the RESET_DONE
  exactly when its confirm (10h, D0h) came before the first FFh in die 0's command log;
  every slot of the program is freed by the RESET_DONE. At least four rounds must have the
  TIMEOUT before the ``DATA_DONE`` of a confirmed operation (the flush aimed at the
  confirm); the rounds with the confirm before the reset and those are printed. The
  timed-out read's slots go back to the bench's pool, as the scheduler would reuse them.
  Then a program on die 0 with its read-back and an erase on every die. The sweep does not
  place the flush before the start job's grant (the latest expiry comes 10 cycles after the
  issue, and the start job is granted before it), so a program flushed before its data
  input is ``chan_reset_pend``'s case. A program's and an erase's ``DATA_DONE`` at the last
  confirm, and the flush's wait for it (sequencer chapter, Events; Timeout and channel
  reset). Seeds 178 (datacenter) and 179 (boot).
``chan_erase``
  One-plane and two-plane erases of programmed blocks on every die: every page of the erased
  planes erased in the die, the other plane untouched, a read of an erased page (FFh,
  descrambled); each erase reports one ``DATA_DONE`` (its D0h issued) before its
  ``OP_DONE``, as every erase that completes in a channel test must (Channel testbench,
  events). Erase.
``chan_reset``, ``chan_read_id``, ``chan_features``, ``chan_status``
  The reset, read ID (00h, 20h), set then get features, and read status operations.
``chan_status_fail``
  Injected program and erase FAIL per plane. Status failures with the plane mask.
``chan_timeout``
  A read and then a program that never end: TIMEOUT after the limit of their kind, reset
  of every die, RESET_DONE no earlier than T_RST after the last reset command, then reads
  work. Per-kind timeouts; die timeout leading to a channel reset.
``chan_tmo_plane``
  A die whose busy time after 32h and 11h is set to 2^40 cycles (R/B# low until a reset),
  in three phases, each followed by the channel reset (one FFh per die, one RESET_DONE) and
  a read on every die that must complete: (1) a two-plane read of die 0, read limit 6,000;
  (2) the same read start of die 0 inserted into die 1's two-plane data output (die 0's 32h
  after die 1's first data-out burst in the bus log; die 1's read without ``DATA_DONE`` at
  the TIMEOUT), after which die 1's output resumes and its read completes whole (one
  ``DATA_DONE``, a decode job for every sector, none dropped); (3) a two-plane program of the
  last die, program limit 8,000: the first command to the die after its 11h is the reset's
  FFh, and every slot of the program is freed once. Each TIMEOUT comes between the limit and
  the limit plus 100 cycles after the die's 32h or 11h (a phase without one fails 30,000
  cycles after its wait began); a timed-out read gets no decode job, and its slots go back
  to the bench's pool. Timeout of the wait for the die inside a two-plane start (sequencer
  chapter, Timeout and channel reset). Seeds 174 (datacenter) and 175 (boot).
``chan_sector_mask``
  Random sector masks: the PHY model counts exactly ``A(t)`` data-out bytes per selected
  sector. Column changes skip unselected sectors.
``chan_scrambler``
  Program and read-back with ``CTRL.SCR_EN`` 1 (the die holds scrambled bytes) and 0 (the
  die holds the slot bytes). Page-seeded scrambler.
``chan_credits``
  Decode-job sink ready in 3% of cycles, buffer grants 15%: nothing lost. Credited FIFOs.
``chan_read_retry``
  The retry sequence as the scheduler issues it: set features of the retry feature address
  to a table entry, then the retry re-read; bit errors tied to that level disappear. A
  second retry re-read with the retry feature address disabled leaves the die's level as it
  was (the channel issues no set features for a re-read). Read retry through feature writes.
``chan_cache``
  Chains of one-sector reads and programs flagged as cache operations, tR and tPROG 4,000:
  at least half of the bytes cross the bus while the array is busy. Cache read pipelining,
  cache program.
``chan_cache_prog_pipe``, ``chan_cache_read_pipe``
  Cache program and cache read chains of six full pages on one die, one and two planes,
  array time 5/4 of a two-plane page's transfer (datacenter; twice it in boot): the time
  per page in steady state is at most 1.10 x max(transfer, array time); transfer, array
  time, their sum and the time per page are reported. Cache program and cache read
  pipelining (the next page's transfer overlaps the array time).
``chan_cache_fail``
  Cache program chains of five pages on every die (plane 0, plane 1, two planes) with a
  program failure injected into one page in the middle of each chain: that program, and
  only it, completes with FAIL and the failed plane in ``fail_planes`` (expected from the
  injection). FAILC of a cache chain.
``chan_suspend``
  A program suspended, a read during the suspension, the program resumed and completed.
  Program suspend.
``chan_susp_gate``
  Suspend (61h) and resume (D1h) entries enabled with ``CTRL.SUSP_EN``, minimum run 100,
  ``T_WB`` 40; the test posts the suspends and resumes as the scheduler would. Every 61h
  must come at least ``T_WB`` + 4 cycles after die 0's last confirm (10h) or resume (D1h) in
  its command log, with die 0's R/B# pin low for at least 4 cycles. (1) A single-plane
  two-sector program, tPROG 15,000, with its suspend posted during its data input:
  SUSPENDED, the die model suspended, a read of die 0 runs while the program has not
  completed, RESUME; a second suspend posted once RESUMED is seen, checked against the D1h,
  then RESUME; the program completes with its data in the die, and the die counts two
  suspends and two resumes. (2) A program of tPROG 1,000 and first poll 3,000 that has
  ended (R/B# high, not yet polled): a suspend posted 300 cycles after R/B# rose sends no
  61h and gets no SUSPENDED, and the program completes with one ``OP_DONE``. A suspend only
  in the busy phase that R/B# shows (sequencer chapter, Events). Seeds 176 (datacenter) and
  177 (boot).
``chan_susp_drop``
  Suspend (61h) and resume (D1h) entries enabled with ``CTRL.SUSP_EN``, minimum run 100,
  ``T_WB`` 40, tR 100, tPROG and tBERS 400, ``POLL_FIRST_R`` 300; the test posts the
  suspends as the scheduler would. In each phase die 0's suspend is posted while its
  operation runs, and a long bus job of die 1 holds the bus while die 0's R/B# rises: (1) die
  1's two-plane full-page read and die 0's one-sector program, the suspend 100 cycles after
  die 0's 80h, die 1's data output granted at the end of die 0's data input; (2) die 0's
  one-sector program, then die 1's two-plane full-page program, whose data input follows;
  (3) die 0's erase, started between two sectors of die 1's two-plane full-page data
  output, with its suspend. No 61h may reach die 0 once its R/B# pin has been high for more
  than 4 cycles (the synchronizer latency that the chapter leaves open; also the PHY model's
  suspend check), no ``SUSPENDED`` may come, and die 0's operation completes with one
  ``OP_DONE``, its status and its data (erased block); a read of die 0 follows in phases 1
  and 2. Each phase checks its stimulus: die 0's R/B# rose after the suspend was accepted,
  during die 1's transfer. A suspend dropped when its die finished before its command
  (sequencer chapter, Events). Seeds 180 (datacenter) and 181 (boot).
``chan_susp_poll``
  The set-up of ``chan_susp_drop``; the test posts the suspends as the scheduler would, and
  die 0's suspend is taken (``T_WB`` + 4 after its confirm, R/B# low) while a long job of die
  1 holds the bus, so its start waits, and die 0's R/B# rises during that job: (1) die 0's
  one-sector program, then die 1's two-plane full-page data output, the suspend 100 cycles
  after die 0's 80h; (2) die 0's one-sector program, then die 1's two-plane full-page
  program data input (with three dies or more, a one-sector program of die 2 posted once it
  has begun), run first with ``CTRL.SUSP_EN`` clear and no suspend, then with the suspend
  as in (1); (3) die 0's erase started between two sectors of die 1's two-plane full-page
  data output, with its suspend. In (1) and (3) die 0's first 70h or 78h after its R/B# pin
  rose must come within ``T_s + POLL_INT + 4`` cycles of the rise (``T_s``: the output time
  of die 1's sector in progress at the rise plus 4, or the next one, from the PHY model's
  sector log); in (2), where no poll is inserted into a data input, the cycles from die 1's
  last confirm to die 0's first status command with the suspend must not exceed those
  without it (both printed). Each phase checks that it reached its case (the suspend
  accepted by ``T_WB`` + 4 after die 0's confirm, die 1's job on the bus by then, die 0's
  R/B# rise after that and during die 1's job, no 61h to die 0; in (2) die 2's start after
  die 1's data input) and fails otherwise; as in ``chan_susp_drop``, no 61h once R/B# has
  been high for more than 4 cycles, no ``SUSPENDED``, one ``OP_DONE`` of die 0's operation
  with its status. Fails on the sequencer whose suspend start keeps waiting for the bus
  after its die shows ready: phases 1 and 3 in both configurations, phase 2 in datacenter
  only. With two dies (boot) phase 2 does not tell that sequencer from the one with the
  rule: nothing else waits for the bus at the end of die 1's data input, and die 0 was
  polled as soon after die 1's confirm with the suspend as without it; with three dies or
  more, die 2's start waits beside die 0's suspend start and goes before it in the round
  robin of starts, while a poll goes before both. A suspend that waits for the bus
  withdrawn when its die shows ready, and the R/B#-to-poll time of its poll (sequencer
  chapter, Events and Jobs between data output sectors). Seeds 182 (datacenter) and 183
  (boot).
``chan_dq_busy``
  Random 4 KiB reads, one stream per die, tR 4,000, no back-pressure: the cycles with a
  ``we`` or ``re`` beat over 20,000 cycles. Checked against 80% in the datacenter
  configuration, reported in the boot one. Random 4 KiB reads keep the DQ bus at least 80%
  busy (the requirement is at the top level; this is the channel's share of it).
``chan_random``, ``chan_random_s2``, ``chan_random_s3``
  Random mixes on fixed seeds with random timings, latencies and back-pressure. Random
  traffic with back-pressure.
``chan_reset_traffic``
  Asynchronous reset under random traffic, then clean traffic. Reset under traffic.
``chan_raw``
  Raw reads (random masks) and raw programs then raw read-back: area bytes move as they
  are, no scrambler. Raw reads and writes without ECC.
``chan_bus_insert``
  A whole-page read of one die (one plane, then two planes; die 0, then die 1), and once
  its data output has begun a read on every other die (random planes and sectors): in the
  bus log, each other die's read start (00h .. 30h) lies between two data-out bursts of
  the outputting die, and the second burst follows a column change (05h .. E0h for one
  plane, 06h .. E0h for two), so at most one start runs per sector boundary; every byte of
  every read is checked by the scoreboard; each inserted die's data comes after the
  output it was inserted into. Read starts between the sectors of a data output.
``chan_bus_abort``
  A two-plane read of die 0 paused for die 1's read start; while die 1 is selected: abort
  of die 0's plane 0 tag (the rest of plane 0 dropped, plane 1 resumes with 06h .. E0h and
  is right), abort of both tags (no data out of die 0 after the pause, the read cut), abort
  of die 1's tag (die 1's read cut before its output, every job dropped; die 0 right). The
  bus log shows die 1's confirm after the abort (the abort came during the pause); every
  selected sector gets exactly one decode job. Abort while a data output is paused.
``chan_bus_reset``
  A channel reset requested while a data output is paused: with three dies or more, die
  2's read hangs and times out while die 0's two-plane output is paused for die 1's
  two-plane read start (die 1's wait after 32h made long); the TIMEOUT event comes while
  die 1 is selected. In the boot configuration (two dies) the inserted read of die 1 hangs
  and times out during die 0's resumed output. Die 0's read completes whole and right, every
  die gets one reset command, RESET_DONE follows, the flushed read gets no event, and reads
  on every die work afterwards. Channel reset during a paused output.
``chan_bus_poll``
  Die 0 reads whole two-plane pages at T_MAX; the other dies program one sector, erase and
  read with busy times that end during die 0's output, and during later outputs get a set
  features, a get features and a reset of one die (with two dies, one after the other).
  Last phase (three dies or more): every other die erases a block, with busy times that
  end within a few cycles of each other during die 0's output. From the PHY model's bus
  log, poll latency records and sector log: every short start (EFh, EEh, FFh) comes within
  one sector area of die 0's data after it was issued and die 0 outputs data after it
  (inserted at the next boundary); the status poll of every busy period that ends during
  die 0's output (program, erase, set features, reset) comes within one sector area of data
  after R/B# high (or the first check, when later), and its time from then is below the
  output time of the sector in progress when the sequencer sees R/B# high (measured from
  its first to its last data-out beat) plus ``POLL_INT`` plus the R/B# synchronizer latency
  of four cycles (the requirement; worst printed, with the count above the nominal bound of
  a full-rate sector); the polls whose dies are seen ready in one sector all come at that
  sector's end, with no page data between them (at least one such shared boundary in the
  last phase). CE# and timing rules by the PHY model, data and results by the scoreboard.
  Polls and short starts between the sectors of a data output; several polls at one
  boundary.
``chan_bus_poll_rand``
  Random variant on fixed seeds: random timings, back-pressure on every port and a slow
  buffer port (data-out waits for credits inside sectors), six rounds of a two-plane read
  of a random die at a random t with programs, erases and reads of the other dies ending
  during it and set features, get features and resets at random sector points, in some
  rounds an abort of one of the read's tags while its output is paused for an inserted
  job. Each poll of a busy end during the output, and each short start issued during it,
  comes within ``ND - 1`` sector areas of data, every poll below the measured bound of
  ``chan_bus_poll`` (credit waits lengthen sectors, and the bound with them; the count
  above the nominal bound is printed). Then a channel reset while
  the output is paused with an inserted poll: a cache program waiting for ARDY is polled
  at every boundary while another die's erase hangs and times out (three dies or more;
  tries with the timeout moved until the TIMEOUT comes with the poll's CE# low); with two
  dies the cache program itself times out between its inserted polls (a die's timeout is
  not taken while its own job runs). RESET_DONE follows, the output's read completes whole
  and right, every die works afterwards. Inserted polls with back-pressure, aborts and a
  channel reset.
``chan_abort``
  Abort by tag of a program past its confirm (it finishes and reports its status) and of a
  two-plane read during its data output (it is cut: fewer data-out bytes than the whole
  read; late jobs and end events accepted; every selected sector gets exactly one decode
  job, the cut and discarded ones dropped, at least one of them), then clean traffic on
  every die. Abort mid data-out.
``chan_dec_room``
  Drop descriptors of aborted reads written back to back against a nearly full decode job
  queue, with the codec's sink taking no job. Round 1: a three-sector read of die 1 leaves
  three decode jobs queued; then a two-plane read of die 0 (tR 20,000) with holes in its
  mask (sector 3 of plane 0, sector 1 of plane 1; one tag for both planes) is aborted 300
  cycles into its tR with the buffer port not ready until 1,000 cycles after the tR, so its
  two drop descriptors go to the buffer back to back with one queue entry free. Round 2: a
  two-plane read of every sector of die 0 aborted so with the queue empty: more job writes
  back to back than the queue holds. The codec takes jobs again 3,000 cycles after the
  buffer. Checked: every selected sector of an aborted read gets exactly one decode job,
  dropped; the read of die 1 gets one job per sector, none dropped, its slots right; no
  assertion fires (``a_dec_room``, ``a_dec_kept``); then a read and a program on every die.
  A decode job word loaded only with a queue entry for it (PHY adapter chapter, Receive
  path). Seeds 170 (datacenter) and 171 (boot).
``chan_smoke``
  Boot only, on its own bench (``tb_chan_smoke``, ``+bp``: random ready on the buffer,
  lookup, free and decode job ports; no seed given), with a die stub in place of the models
  (R/B# low while busy, status E0h when ready, data-out bytes four cycles after their
  request): a single-plane program with a hole sent as FFh fill, its bytes in the stub
  checked against a bit-serial scrambler, read back (decode jobs and slot contents) and a
  read ID; a two-plane program merged from two commands and a two-plane read of two runs
  per plane; three random cache reads; a two-plane erase, and an erase suspended for a read
  and resumed, each with its ``DATA_DONE`` as the die's next event after the issue (before
  the ``OP_DONE``, before the SUSPENDED); a suspend with nothing to suspend, dropped without
  an event; the DQ-busy share over 20,000 cycles with one 4 KiB read outstanding per die
  (reported; checked against 80% only with eight channels); an abort after the first sector
  of a four-sector read (four decode jobs, the last three dropped); an erase whose die stays
  busy: ``DATA_DONE``, TIMEOUT, RESET_DONE and one reset command per die.

Interpretations
---------------

Where the specification leaves a point open, the benches assume:

- The sector index of decode jobs, address tags and scrambler seeds is dense in the
  two-plane page: ``p * SPP + i`` (the sector mask keeps bit ``16p + i``).
- The ``k``-th selected sector uses the ``k``-th slot of the reserved chain.
- A read completes on ``DATA_DONE`` and its decode jobs; ``OP_DONE`` for a read is optional.
- ``T_WB`` restricts status commands and data-out requests after a busy-causing command;
  other commands (a suspend) are not restricted by it.
- ``T_WHR`` applies to every data-out request, so after a change-column confirm the larger
  of ``T_WHR`` and ``T_CCS`` applies; ``T_CA`` applies across chip enables.
- ``dqs_gate`` is a registered output: the PHY model takes its value of the return cycle
  before it drives the bytes of that cycle.
- A cache program's ``OP_DONE`` (status byte valid) means the page is in the array.
- The die model needs no busy time after ``32h`` and ``11h`` (tDBSY 0; the specification
  has no register for it). The die's tFEAT equals ``T_FEAT`` and its tRST is below
  ``T_RST``.
- A program writes only its selected sectors' columns; ``chan_prog_holes`` checks that the
  unselected columns stay erased, the other tests do not check them.
- A raw sector is the area of ``A(t)`` bytes at column ``i * A(t)``, moved as it is; a raw
  read may or may not queue decode jobs (400 cycles after its ``DATA_DONE`` the slots that
  got no job are checked as they are).
- An aborted read may end with ``DATA_DONE``, ``OP_DONE`` or no event; it must be cut.
- In the reset test the dies are powered up again with the channel (the controller reset
  is a system reset); the scheduler's reissue after a channel reset is not modelled.

Not covered here: erase suspend at the channel level (only ``chan_smoke``'s die stub
suspends an erase), the interval between status polls (only the first poll is checked),
abort of a queued operation before it reaches the bus.

Results
-------

Run with ``bash dv/scripts/run_tests.sh`` on the lines ``nand_model_*`` and ``chan_*`` of
``dv/tests.txt`` (Verilator, assertions on, random initial state). Every failing test is
listed with its reason in ``dv/known_issues.txt``. The model checkers themselves are
exercised by ``nand_model`` (each timing checker is made to fire).

Measured in the DQ-busy test (20,000 cycles, PHY model count, equal to the channel's
``dq_busy_o`` count): 0.853 to 0.868 of the cycles busy in the datacenter configuration
(requirement 0.80), 0.440 in the boot configuration, where the buffer (16 slots) cannot
hold two 4 KiB reads per die, so no read is marked as a cache read.

Measured in the cache pipeline tests (one die, six full pages per chain, t = 40 datacenter,
t = 8 boot; steady state over pages 1 to 5; transfer = PHY model data cycles per page):

=============================  ===================  ========  =====  =====  =============
Test                           chain                transfer  array  sum    time per page
=============================  ===================  ========  =====  =====  =============
``chan_cache_prog_pipe_dc``    program, one plane   4417      11020  15437  11043.0
``chan_cache_prog_pipe_dc``    program, two planes  8834      11020  19854  11070.0
``chan_cache_read_pipe_dc``    read, one plane      4416      11020  15436  11021.5
``chan_cache_read_pipe_dc``    read, two planes     8832      11020  19852  11026.0
``chan_cache_prog_pipe_boot``  program, one plane   537       2132   2669   2156.0
``chan_cache_prog_pipe_boot``  program, two planes  1074      2132   3206   2176.0
``chan_cache_read_pipe_boot``  read, one plane      536       2132   2668   2133.5
``chan_cache_read_pipe_boot``  read, two planes     1072      2132   3204   2132.0
=============================  ===================  ========  =====  =====  =============

Limit checked: 1.10 x max(transfer, array) (12,122 datacenter, 2,345 boot). In
``chan_prog_holes`` the data-in byte and ``85h`` counts equal the expected ones in both
configurations (datacenter: 95,410 data-in bytes and 30 ``85h`` for the programs with the
entry enabled; 137,255 bytes and no ``85h`` for the programs, other random masks, with it
disabled).

Die scheduler bench: copyback
-----------------------------

Tests of ``dv/sched/tb_idn_sched`` for copyback (copyback chapter), written from that chapter
(Die scheduler, Liveness; Recovery engine for the outcome; DMA for the answers to re-encode
and discard fetches) and the scheduler chapter, not from the RTL. They are lines of
``dv/tests.txt`` (``make test``). The scheduler's copyback port (``cb_i``, ``cb_valid_i``,
``cb_ready_o``) and its ``CB_BOUND`` parameter are connected when ``dv/sched/sched.f`` defines
``IDN_TB_SCHED_CB``; without it the bench builds against a scheduler without them and every
copyback test fails at its start ("the scheduler under test has no copyback port").

What the bench has for copyback:

* Front-end model (``sched_fe``, ``+cb_pct``): copybacks with source die, plane mask, block,
  page and sector mask drawn as for reads, the destination on the same die (another block,
  or another page of the same block, never the source page), another die of the channel or a
  die of another channel (one third each), destination block and page on the same four
  blocks and pages as the other commands, destination ``t`` drawn in ``T_MIN..T_MAX``. A
  copyback is sent only when both credits are there (two of one die) and takes them in one
  cycle; no command follows in the next cycle. ``+cb_pairs``: every command two-plane on a
  die pair (2d, 2d + 1): half copybacks (either direction), a quarter programs of a full page,
  a quarter reads.
* Recovery-side model (``sched_rec``): after the read's ``OP_DONE`` (or its end at a channel
  reset after its data output) a share of the copybacks (``+cb_rt_pct``) is retried one to
  three times, each attempt a retry request with the whole sector mask and a random table
  entry; after the last attempt the done request (restore as for a read); then the outcome on
  ``cb_i`` after a decode latency of 5 to ``DEC_MAX`` (100) cycles: not ``ok`` for an aborted
  copyback, for a read or re-read that timed out, and for ``+cb_fail`` percent of the others;
  ``ok`` otherwise. No outcome when the read entry was cut while queued. A copyback completes
  when its program entry has ended (``OP_DONE``, ``TIMEOUT`` or ``CUT``), its outcome was
  taken (or its read entry cut) and the restore owed has ended. ``cb_ready_o`` low while
  ``cb_valid_i`` is high fails.
* DMA model (``sched_mem``): a fetch with ``reenc`` is answered with ``prog_ready`` after 20 to
  ``REENC_MAX`` (300) cycles, no host data; in error (``prog_ready_err``, the chain freed in
  the slot pool with ``prog = 1``) when the tag was aborted before the answer (the DMA's
  stop state); a fetch with ``discard`` is answered in error after 2 to 20 cycles and frees
  the chain. A copyback chain is freed only by its program's end (``OP_DONE``, ``TIMEOUT``,
  ``CUT`` after its issue) or by such an error answer: never at its read's data output, and a
  chain release (``res_rel_o``) of a program-class chain fails. With ``+cb_pct=100`` a
  read-class reservation fails (re-reads reserve nothing).
* Channel model (``sched_chan``): a copyback read placed on a die whose program or erase is
  suspended fails. A copyback's set features are never made to time out (the recovery model
  does not model an attempt ended by its own set features' timeout).
* Scoreboard (``sched_sb``): a copyback is one tag with a read entry (source fields) and a
  program entry (destination fields); the same-block order check at every issue sees them as
  a read of the source die and a program of the destination die, and the program entry never
  waits for its own read entry. Checked: the read and every re-issue of it carry the source
  fields, no ``retry`` flag, and one chain that is a program-class reservation of its sector
  count used by no other tag; every re-read selects the whole sector mask on that chain, at
  the retry level, with no reservation of its own; the outcome is taken once, after the read
  was issued, with the program entry not fetched or ended (``CB_WAIT``); the fetch comes once,
  after the outcome, with ``reenc``, ``discard`` exactly when the outcome was not ``ok``, the
  destination die, block, page and ``t``, the source sector mask and the copyback's chain; the
  program is issued only after an ``ok`` outcome and the re-encode's ``prog_ready``, on the
  same chain, with the destination fields; no merged operation contains a copyback entry; a
  ``CUT`` of the read entry only for a copyback aborted before its grant, a ``CUT`` of the
  program entry only with its read entry before the grant, after a discard or re-encode error,
  or after a channel reset that interrupted its issued program. In the copyback tests the
  program-class grants whose owner is known (a program's fetch, a copyback's read) are
  checked in command order among all grants of commands of one die (a copyback counts as a
  program of both its dies, copyback chapter, Reservation). At the end: one outcome per
  copyback not cut while queued, every credit back, no slot held (``+pool=1``), every event
  forwarded.
* Liveness: the bench checks the wait of every queue entry (counted by the die engines while
  its channel is not in reset) against the bound of its test's kind, ``live_bound`` of
  ``idn_sched_tb_pkg``, derived in the scheduler chapter (Test) from the configuration, the
  models' settings and the program choice; the scheduler's own liveness assertion is built
  with the largest bound of the configuration (``LIVE_BOUND_MAX``: copybacks at a quota of one
  two-plane page). A bound is the grants that may go before an entry, times the time one
  grant holds its slots, divided by the programs that hold slots at once at the test's quota
  (``q / MAX_RD``), plus the entry's own die (its twelve other entries, each an erase and the
  channel time: 55,200 cycles). Grants ahead: ``DIE_Q_DEPTH * 16 * NUM_DIES`` without
  copybacks (4,096 datacenter, 512 boot); with copybacks every older command, each within
  ``16 * NUM_DIES`` program takes of the one it waits for and one more, a program offered
  past a copyback in the two cycles of its die's wait flag (131,328 and 1,040). Time per grant:
  a program's grant-to-release time, 7,750 cycles (fetch 150, an erase on its die 4,500, array
  time 3,000, channel time 100); in a copyback test the copyback's, 14,760: the source die's
  wait (an erase, 4,500), ``CB_ATT`` = 4 attempts of ``T_ATT`` = 590 cycles each (set features
  50, re-read 240, two channel times of 100, the decode latency 100), the re-encode (300), the
  destination die's wait (an erase, 4,500), the program's array time (3,000) and the channel
  time (100). The bounds: datacenter 5,348,450 cycles without copybacks at the default quota
  (192 slots) and 31,799,200 at one two-plane page (``sched_pool_quota_dc``, ``sched_dl1_dc``,
  ``sched_dl2_dc``); with copybacks 322,502,160 at the default quota and 1,934,677,920 at one
  page (``sched_cb_dir_dc``, ``sched_cb_quota_dc``, ``sched_cb_dl_dc``); boot (default quota
  one page) 4,023,200 without and 15,169,440 with copybacks. Each test prints its bound and
  the longest wait seen. The cycle watchdog of a test is its bound plus 500,000 cycles (at
  least 3,000,000), so that a stall fires the liveness check first.

  These bounds are much looser than the single ``LIVE_BOUND`` of earlier versions (256 *
  14,760 + 55,200 = 3,833,760 cycles datacenter, 32 * 14,760 + 55,200 = 527,520 boot, with the
  watchdog at ``LIVE_BOUND + 500,000``, at least 3,000,000): from 1.4 times it (datacenter,
  no copybacks, default quota) to 505 times (datacenter copybacks at one page), 7.6 and 29
  times in boot. A stall is therefore caught much later, and the test runner's wall-clock
  limit (1,800 s) may end a stalled run first: the datacenter tests of the run below simulated
  1,064 to 1,140 cycles per CPU-second (``sched_cb_quota_dc``, ``sched_cb_dir_dc``,
  ``sched_cb_rand_dc``, ``sched_pool_quota_dc``, ``sched_dl1_dc``, ``sched_dl2_dc``), so
  about 2,000,000 cycles in the limit, below every datacenter bound (5,348,450 and up: a
  stalled copyback test would need about 300,000 to 1,800,000 CPU-seconds to reach its
  check); the boot tests ran 11,909 (``sched_pool_quota_boot``) and 12,884
  (``sched_cb_quota_boot``) cycles per CPU-second, about 21,000,000 cycles in the limit,
  above the boot bounds. The speed of a stalled run was not measured (a run with less
  traffic simulates faster). A time-out is a failure of the test, but it names no stalled
  entry.
  ``CB_BOUND`` counts from the copyback's grant: its read
  entry is eligible then (copyback chapter, Reservation), so it waits only for its die, each
  other entry of the die once (twelve entries, each at most an erase and the channel time,
  4,600, or a read's four attempts, 2,360), then its own attempts; twice that, for re-runs
  after channel resets and host reads' suspend windows: 2 * 12 * (4,600 + 2,360) = 167,040
  cycles in both configurations.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test: configuration, list
     - What it checks
   * - | ``sched_cb_dir_boot``: boot, make test
       | ``sched_cb_dir_dc``: datacenter, make test-long
     - Directed (``+cbdir=1``, slot pool on, quota at one two-plane page), then 300 random
       commands with 20% copybacks: copybacks from die 0 onto die 0 (another block; the same
       block, another page), to die 1 and to the first die of channel 1, each run to its end
       (four copyback programs issued); a program of the source page and an erase of the
       destination block posted before a copyback and a read of its destination block posted
       after it (the scoreboard's block order at every issue); two copybacks crossing each
       other's blocks (die 0 block 7 to die 1 block 8, then back); behind an erase of die 0,
       a program of die 0, a copyback from die 1 to die 0 and a program of die 0, each a full
       two-plane page, granted in command order; behind an erase, a single-plane copyback of
       plane 0 next to a read of plane 1 of its source page and a program of plane 1 of its
       destination page (no merged operation holds a copyback entry); suspend enabled: a
       copyback read on die 0 while its program runs causes no ``SUSPEND`` until the read is
       issued, and a copyback read posted with a host read that suspends the program is not
       placed while the program is suspended (the host read's ``SUSPEND`` is required).
   * - | ``sched_cb_rand_boot``: boot, make test
       | ``sched_cb_rand_dc``: datacenter, make test
     - 1,500 random commands with 20% copybacks (``+cb_pct=20``) on all dies, slot pool on,
       20% of host reads and 20% of copybacks retried, 10% of the other outcomes not ``ok``
       (``+cb_fail=10``): every scoreboard check above, a discard and a copyback re-read
       required, no slot leak, the liveness assertions.
   * - | ``sched_cb_quota_boot``: boot, make test
       | ``sched_cb_quota_dc``: datacenter, make test-long
     - Quota at one two-plane page (``+quota=8``, ``+quota=32``), ``+cb_pairs``: 600 (boot) and
       300 (datacenter) two-plane commands on die pairs, half copybacks in both directions on
       the same four blocks, a quarter full-page programs, a quarter reads, so that
       destination queues fill with program entries in ``CB_WAIT``: every command ends within
       the liveness bound, no leak.
   * - | ``sched_cb_retry_boot``: boot, make test
       | ``sched_cb_retry_dc``: datacenter, make test-long
     - 800 copybacks only (``+cb_pct=100``), 70% retried one to three times, channel timeouts
       (``+tmo_pm=40``): each re-read selects the whole mask on the copyback's chain at the
       attempt's table entry, the pool model fails any read-class reservation, the level is
       set before each re-read and restored by the done request, other operations never run
       at a retry level; a re-read issued again after a channel reset (on its chain) is
       required.
   * - | ``sched_cb_abort_boot``: boot, make test
       | ``sched_cb_abort_dc``: datacenter, make test
     - Directed (``+cbdir=2``): one copyback of die 0 to die 1 aborted in each phase: queued
       behind a read without slots (both entries cut, no read issued, no outcome), granted
       with its read waiting behind an erase, read issued (both: the read runs on, outcome
       not ``ok``, discard, no program), outcome decided and held (``CB_WAIT``) and fetch
       accepted during the re-encode (both: ``ok``, the re-encode answered in error, ``CUT``,
       no program), data ready with die 1 busy and program issued (both: the program runs),
       and in the cycle the reservation port takes its request (runs on as after the grant);
       then, with die 0 busy with an erase so that the command is still queued, a copyback
       aborted in its acceptance cycle and one in the next cycle (its program entry's insert
       cycle), an erase aborted in its acceptance cycle and one a cycle later: no operation
       of the command issued, two ``CUT`` events for a copyback (no outcome) and one for an
       erase, no reservation, every credit back; then 600 random commands with 30% copybacks
       and aborts (``+abort_pm=20``).
   * - | ``sched_cb_reset_boot``: boot, make test
       | ``sched_cb_reset_dc``: datacenter, make test
     - 1,000 random commands with 40% copybacks, channel timeouts (``+tmo_pm=30``), 20% of
       copybacks retried, read data outputs ended just after another operation's timeout
       (``+land_tmo=300``): required at least once each: a copyback read issued again on its
       chain after a channel reset, a copyback read's own timeout (no chain release; the
       discard frees the chain), a copyback program cut by a reset of its channel after its
       issue, a copyback read ended by a reset after its data output. Source and destination
       fall on one channel for two thirds of the copybacks. Resets while a program entry waits
       in ``CB_WAIT`` or is being built happen in the random stream and are checked, but are
       not counted or required.
   * - | ``sched_cb_dl_boot``: boot, make test
       | ``sched_cb_dl_dc``: datacenter, make test
     - Directed deadlock scenarios (``+cbdir=3``), quota at one two-plane page, suspend off:
       (1) the queues of dies 0 and 1 filled (seven copybacks, a full queue with the erase)
       with two-plane copybacks from 0 to 1 and from 1 to 0 on crossing blocks, behind an
       erase on each die; (2) a copyback whose destination block has a read posted before it
       that waits for its reservation while a program behind an erase holds the quota; (3) a
       host read of die 1 retried three times, with two copybacks to die 1 posted once its
       retry sequence started. Each must complete within 60,000 cycles.

Results
~~~~~~~

This version (the scheduler with the registered insert at each die engine, split into
``idn_sched_ent``, ``idn_sched_cst`` and ``idn_sched_pf``, and the liveness bounds per kind
of test): ``bash dv/scripts/run_tests.sh`` on the 57 ``sched_*`` lines of ``dv/tests.txt``
with 3 jobs (Verilator, assertions on, random initial state, coverage builds). With the
bench as it was, 55 pass and ``sched_cb_reset_dc`` and ``sched_cb_reset_boot`` fail on the
scheduler's copyback liveness assertion (a program entry 167,040 cycles in ``CB_WAIT``): the
channel model's ``+land_tmo`` path timed out the set features of a copyback's retry
attempt, which the recovery model does not model, so the copyback got no outcome (a bench
fault; the channel model now never picks a copyback's set features there). With that
change the four tests it can touch (the ``+land_tmo`` tests: ``sched_cb_reset_dc``,
``sched_cb_reset_boot``, ``sched_land_dc``, ``sched_land_boot``) were run again and pass
(104, 55, 35 and 20 CPU-seconds); the other 53 were not run again (the change picks a
different operation only when a copyback's set features is running, and only with
``+land_tmo``).
``sched_land_dc`` passes with the slot pool model's rule for a retry attempt ended by its
set features' timeout before its re-read was issued (the release of the chain granted to
it, in which no sector landed, is accepted; 3 such attempts in the test, 1 of them with a
chain granted, which was released). ``sched_pool_quota_dc`` passed within the limit: 399
CPU-seconds (439 s), 443,819 cycles, longest entry wait 281,767 cycles (bound 31,799,200);
``sched_cb_quota_dc`` 469 CPU-seconds, longest wait 491,024 cycles (bound 1,934,677,920).
The 57 tests of the first run took 3,425 CPU-seconds, builds apart (datacenter bench 672,
boot 167).

Run with ``bash dv/scripts/run_tests.sh`` on the 57 ``sched_*`` lines of ``dv/tests.txt`` (the
43 earlier scheduler tests and the 14 above; Verilator, assertions on, random initial state),
against the scheduler of commit f09ff55: all 57 pass. On earlier forms of the copyback
scheduler these tests found, each fixed in the scheduler and its chapter since:

* commit 0a7cb00: a copyback read granted while it depended on an older copyback's program
  entry of its block was offered as a candidate (the scheduler's ``a_cand_ready``;
  ``sched_cb_retry_boot``: tag 3's read on die 0 at cycle 14,461, behind tag 7's program entry
  in ``CB_WAIT``); the read entry is now reserved only once eligible;
* commits 6f85acc and 9afecad: a copyback granted while a retry sequence held its source die,
  whose read then either never ran while the sequence waited for the die to be quiet
  (``a_cb_live`` past ``CB_BOUND``; ``sched_cb_rand_boot``: tag 11 granted at cycle 11,041 in
  read tag 7's sequence on die 3) or ran at the other tag's retry level (the scoreboard;
  ``sched_cb_retry_boot``: tag 10's read at cycle 150,695 at copyback tag 3's level on die 2),
  in ``sched_cb_rand``, ``sched_cb_retry`` and ``sched_cb_reset`` of both configurations; a
  copyback read now does not run while a retry sequence holds its die;
* commit b4e7f21: in ``sched_cb_retry_dc`` a copyback read issued with cache on die 9 at cycle
  59,995, whose follower (a copyback read) was then held back by a retry sequence: the channel
  model's cache check failed 20,000 cycles later; an owed cache follower is now sent even
  when it is a copyback read.

Measured on commit b4e7f21 (cycles of the bench clock; each test's own printout):

==========================  =================================================================
Test                        Result
==========================  =================================================================
``sched_cb_dl_dc``          scenarios (1) 22,529, (2) 8,053, (3) 4,438 cycles (limit 60,000)
``sched_cb_dl_boot``        scenarios (1) 21,561, (2) 7,225, (3) 4,717 cycles
``sched_cb_quota_dc``       108 copybacks, all programmed, 840,722 cycles; longest wait to a
                            first issue 594,958 cycles (a program; the single bound of
                            that version, 3,833,760);
                            357 CPU-seconds, the longest scheduler test
``sched_cb_quota_boot``     276 copybacks, 1,098,096 cycles; longest wait 56,164 cycles
``sched_cb_rand_dc``        191 copybacks, 15 discards, 68 re-reads, 113,235 cycles
``sched_cb_rand_boot``      247 copybacks, 23 discards, 106 re-reads, 844,462 cycles
``sched_cb_reset_dc``       350 copybacks: 16 reads and 2 re-reads issued again after a reset,
                            74 read timeouts, 40 programs cut by a reset, 93 reads ended by a
                            reset after their data output
``sched_cb_reset_boot``     310 copybacks: 3 and 1 issued again, 56 read timeouts, 5 programs
                            cut, 37 reads ended by a reset
``sched_cb_retry_boot``     800 copybacks, 1,069 re-reads (4 issued again after a reset), no
                            read-class reservation, 1,251,479 cycles
``sched_cb_abort_dc``       all eight directed phases; random part: 136 copybacks, 46 cut
                            before the grant, 4 discards, 1 program of an aborted copyback run
``sched_cb_abort_boot``     all eight directed phases; 151 copybacks, 119 cut before the
                            grant, 12 discards, 5 programs of aborted copybacks run
``sched_cb_dir_dc``         every directed part; 56 copybacks, 208,575 cycles
``sched_cb_dir_boot``       every directed part; 60 copybacks, 234,589 cycles
==========================  =================================================================

Not done: the abort "in the cycle of the reservation take" is placed in the cycle the
reservation port takes the copyback's request (the scheduler's internal take is not visible
at its ports; an abort then or later must leave the copyback running); channel resets while
a program entry waits in ``CB_WAIT`` or is being built, and during a copyback's retry
sequence, occur in the random tests but are not counted or required; a copyback's set
features are never made to time out; no test posts a copyback onto its own source page.

Die scheduler bench: reads overtaking a ready program or erase
--------------------------------------------------------------

A directed phase of ``dv/sched/tb_idn_sched`` (``+hot=1``, before the random phase of the
test) for the die's turn (die scheduler chapter, Dispatch, rule 5, and Liveness), written
from that chapter, not from the RTL; lines of ``dv/tests.txt`` (``make test``). The rounds'
measured times and read counts are given in the die scheduler chapter, Test. The scoreboard
counts, per die, the reads issued and the operations issued that are neither a read nor a
``SUSPEND`` or ``RESUME``, and, over all dies, the suspends issued.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test: configuration, list
     - What it checks
   * - | ``sched_hot_boot``: boot, make test, seed 1
       | ``sched_hot_dc``: datacenter, make test, seed 1
       | ``sched_hot_susp_boot``: boot, make test, seed 2, suspend enabled (``+susp=1``)
     - Five two-sector reads of die 0 over four blocks kept in flight (each posted again
       whenever fewer than five are in flight), random commands off; after 2,000 cycles
       round 0 posts three two-sector single-plane programs to three other blocks of die 0,
       then round 1 an erase and two such programs. For each of the three, counted from three
       cycles after it is ready (a program once its data is in the buffer, an erase once it
       is accepted; no older entry has its block): the reads of die 0 issued until its issue
       are at most ten times one more than the operations that are no read issued on the die
       meanwhile (itself not counted), plus four per suspend issued meanwhile (only die 0 has
       operations in this phase); every round must have issued its three operations within
       60,000 cycles while the reads keep coming. Then the reads stop, everything drains and
       300 random commands follow (``+ncmd=300``) with the bench's usual checks. There is no
       datacenter line with suspend.

Recovery engine bench: aborted operations cut by a channel reset
----------------------------------------------------------------

Directed tests of ``tb_idn_rec`` (``rec_test``), written from the architecture chapter
(Errors and recovery: a program past its confirm finishes and reports its real status,
interrupted or suspended programs and erases complete ``RESET_ABORT``) and the recovery
engine chapter (Rules, ``CUT``). The test drives the command snoop, the abort, the codec's
sector results, the scheduler's events (``DATA_DONE``, ``SUSPENDED``, ``OP_DONE``, ``CUT``)
and the DMA's (``PROG_READY``, ``DRAINED``, ``RELEASED``) and checks each stopped command's
end: its release, no completion in the 40 cycles before the bench answers the release with
``RELEASED``, then one completion with the expected status and a zero ``result``, no
delivery; and no slot freed by the engine. Lines of ``dv/tests.txt`` (``make test``); the
recovery engine chapter, Verification status, says what ran.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test: configuration, list
     - What it checks
   * - | ``rec_abort_cut_dc``: datacenter, make test, seed 330
       | ``rec_abort_cut_boot``: boot, make test, seed 331
     - A program aborted after ``PROG_READY`` and its ``DATA_DONE`` (last confirm issued) and
       then cut: ``RESET_ABORT``; the same, then polled (``OP_DONE``, no ``CUT``): ``OK``;
       one aborted after ``PROG_READY`` and cut without a ``DATA_DONE`` (flushed before its
       data input): ``ABORTED``. An erase with a ``SUSPENDED`` naming its tag, aborted and
       cut: ``RESET_ABORT``; an erase aborted while queued and cut:
       ``ABORTED``. A copyback whose read half ended ``ok`` (two clean sectors, the read's
       ``DATA_DONE``), aborted after ``PROG_READY`` and its program's ``DATA_DONE`` and cut:
       ``RESET_ABORT``; one aborted during the re-encode (``DRAINED``, ``CUT``):
       ``ABORTED``.
   * - | ``rec_abort_erase_dc``: datacenter, make test, seed 332
       | ``rec_abort_erase_boot``: boot, make test, seed 333
     - Erases with the ``DATA_DONE`` of their confirm (kind erase): aborted after it and cut:
       ``RESET_ABORT``; aborted after it, then polled (``OP_DONE``, no ``CUT``): ``OK``;
       aborted and cut with no ``DATA_DONE`` (flushed before its start job): ``ABORTED``; not
       aborted, ``DATA_DONE`` then ``OP_DONE``: no completion in the 40 cycles between them,
       then one completion ``OK``.

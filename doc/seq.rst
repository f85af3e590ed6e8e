Channel sequencer
=================

One channel sequencer (``idn_seq``) per channel expands the die scheduler's operations
(``idn_op_t``) into command, address and data cycles on the channel's NAND PHY interface,
interleaves the channel's dies on the bus, tracks each die's busy time, times out busy
phases and resets the channel, and reports operation events (``idn_op_ev_t``). It is
instantiated with its PHY adapter (see the PHY adapter chapter) in ``idn_chan``, whose
ports are those of the interface chapter (unit ports, ``idn_chan``). Every figure below is
in core cycles.

Structure
---------

==================  =====================================================================
Module              Function
==================  =====================================================================
``idn_seq``         operation intake, die contexts, the job offered to the bus engine,
                    event queue, receive credit counter
``idn_seq_die``     one per die: running, pending and suspended operation; job requests;
                    busy-time tracking; timeout; events of the die
``idn_seq_arb``     job arbitration (common round-robin arbiter ``idn_rr_arb``): request
                    classes, the T_RHW hold, the age order of status polls at a boundary
``idn_seq_rst``     channel reset after a timeout; free-only walks of the programs
                    flushed before their data input
``idn_seq_free``    program slot frees: the free queue and its release count
``idn_seq_bus``     bus engine: runs one job (a list of steps), CE# selection, pauses a
                    data output for short jobs of other dies at a sector boundary
``idn_seq_beat``    the bus engine's step execution: the beat of each step (command,
                    address, data input from the transmit FIFO, short data output, plane
                    loop) and the PHY bus cycle
``idn_seq_tim``     the bus engine's NAND timing counters and their comparisons
``idn_seq_runs``    the bus engine's data output of a read: column changes, requests
                    against credits, abort cut
``idn_seq_step``    step lists of the jobs (constant table)
``idn_seq_walk``    sector walker: sector positions, columns, slot chain walk, sector
                    descriptors, program slots into the free queue
``idn_credit_cnt``  (common cell) credits of the PHY adapter's receive FIFO
==================  =====================================================================

Shared channel types (job, job result, sector descriptors, step kinds, the area function
and the scrambler matrices) are in ``idn_chan_pkg``.

Operation intake
----------------

``op_ready_o`` is high when no channel reset is in progress and the pending register of
the target die (``op_i.ldie``) is empty; every die has one running and one pending
operation. ``die_room_o[DIES_PER_CH]`` shows, per die, that its pending register is empty
(a register output); the die scheduler offers an operation to the channel only for a die
with room, so the operation port never waits behind a busy die (asserted in the top). At
intake the sequencer
derives, once per operation:

* the row address of each plane, ``row = (block << (PB + 1)) | (plane << PB) | page``
  with ``PB`` = ``ADDR_FMT.PB`` (page bits above ``PB`` masked), three address bytes;
* the sector area ``A(t) = S + 8 + ceil(m*t/8)``; ``m*t`` is a constant-coefficient
  multiply (one shifted copy of ``t`` per set bit of ``m``).

Columns are never multiplied: the column of sector ``i`` of a plane, ``i * A(t)``, is
accumulated one position per cycle by the sector walker and by the start-column scan.

A pending operation starts when the running one has ended (the cycle after its last
event). A pending program or erase waits while the die has a suspended operation.

Bus jobs
--------

A die context requests one of four jobs; the bus engine runs one job at a time and the
channel bus carries only that job's die, except that a data output may pause at a sector
boundary for short jobs of other dies (the status polls of every die whose poll is due,
and at most one read start, or erase, reset or features start; see below):

==========  ==========================================================================
Job         Content
==========  ==========================================================================
START       command, address and data-in cycles that start an operation (also the
            cache read commands 31h and 3Fh)
POLL        one status read: 78h and the row address of the plane polled, or 70h
XFER        data output after ready (reads, get features)
RESET       FFh to one die (channel reset)
==========  ==========================================================================

Arbitration (``idn_rr_arb`` in ``idn_seq_arb``): while the bus engine is idle, POLL requests
go first, then START requests, then XFER requests (the arbiter sees only the requests of
the first class that has one); within a class the dies take turns (round robin from the
die after the last grant). Polls go first because each is short and ends a finished die's
busy phase, and a START may be a program's data input of a page.
The arbiter sees requests only while the bus engine can take the job in the grant cycle,
so a grant is never held. For ``T_RHW`` cycles after a read's data output another die's XFER is
held back (the bus cannot carry a write beat sooner in any case): the die that just
finished usually receives its next operation within that window, and its start commands
then go first, so its tR overlaps the following data outputs.

Jobs between data output sectors
--------------------------------

A data output job holds the bus for up to a page of data (a 4 KiB read is about 1,160
cycles, a two-plane 16 KiB page about four times that). A job of another die that waited
for it would add that time to its operation: a read start would leave its tR
unoverlapped, and a status poll would see a die's end of busy that much later (and the die
would sit idle). So the bus engine runs short jobs of other dies between the sectors of a
data output. Insertable jobs (``idn_chan_ins_job``):

* status polls (``POLL``: 70h, or 78h with the row of the plane polled, and one status
  byte, per die and plane as in the busy tracking below);
* read starts (``START`` of a read that is not a retry re-read: command and address cycles
  only, the cache read command 31h included; for a two-plane read the wait for R/B# after
  32h);
* short starts (``idn_chan_short_start``): block erase (60h row [60h row] D0h), reset of
  one die (FFh), get features (EEh addr) and set features (EFh addr and one data-in cycle
  of P1..P4).

None of them takes a receive credit, a read descriptor, the sector walker or the transmit
FIFO. Not inserted: program starts (their data input holds the bus for a page), the cache
read end 3Fh (its die outputs only after the running output anyway), retry re-reads (the
die's exclusive retry sequence keeps its own order on the bus), data outputs of any kind (also the four bytes of get
features), suspend, resume, read ID and read status operations, and no job is inserted
into an inserted job.

* Offer: while step ``ST_RUNS`` of a data output job is at a sector boundary and a
  descriptor is left or still coming from the walker, the bus engine raises ``ins_open``.
  A boundary is every cycle in which no request of a sector is open and no column change
  beat is under way: between two sectors, while a column change waits for its first beat
  (``T_RHW`` after the last data-out byte), and after the change's last beat until the
  sector's first request (``T_WHR``, ``T_CCS``). Only the data cycles of a sector and the
  four or seven beats of a column change are no boundary. The arbiter then sees only the
  insertable requests and grants one in the same cycle. The outputting die requests
  nothing while its job runs, so the granted die is always another one. No request is
  issued in the grant cycle.
* Several jobs per boundary: the inserted jobs of one boundary run back to back. In the
  result cycle of an inserted job (``B_DONE``) the bus engine offers the boundary again;
  a job it takes there gets CE# under the usual rule (the previous inserted die's CE#
  high, the next one's low), and the output resumes only when no job is taken. Each die
  is polled at most once per boundary (a mask of the dies polled, ``ins_pdone``), and at
  most one start (read or short start) runs per boundary (``ins_start_ok``, none before
  the output's last sector). A boundary ends with the first data-out request of the next
  sector: the output moves on by a sector after at most one poll per other die and one
  start. After a resume, while the column change has not begun (or after its last beat),
  the boundary stays open for the polls of dies not yet polled there (their R/B# was seen
  during the CE# switch back), not for a start.
* Order at one boundary: status polls first, oldest request first (an age matrix of the
  dies' poll requests, set when a request is raised; requests raised in the same cycle:
  the lower die first), then the start, round robin among the starts. A poll is short
  (four command and address beats, ``T_WHR``, one byte, about 100 cycles with the CE#
  switches) and ends a finished die's busy phase: the die's operation completes (its
  ``OP_DONE`` reaches the scheduler) and its next operation can start; a read start that
  waits one more boundary adds one sector's output (about 290 cycles) to a tR of
  thousands. The oldest request goes first because its die has used more of its bound
  (one sector's output plus ``POLL_INT`` from R/B#). A cache program waiting for ARDY polls
  every ``POLL_INT`` with R/B# high; the poll mask keeps it to one poll per boundary, so it
  cannot hold the output, and a start still runs after it at the same boundary.
* Pause: the data output job is kept aside (its job register, the output state in
  ``idn_seq_runs`` and the walker's descriptors stay as they are). CE# of the outputting
  die goes high under the usual rule (every requested byte returned, ``T_CH`` since the
  last beat), CE# of the other die goes low and ``T_CS`` counts; ``T_RHW`` applies to the
  first command as after any data output. The inserted job runs its steps and its result
  goes to its die context (a poll's status byte comes on the short return path while the
  job waits for it), which counts its busy time or ends its operation from there.
* Resume: CE# switches back under the same rule. The next sector of the output starts
  with a column change, 05h col col E0h, or for a two-plane read the plane-select form
  06h col col row row row E0h; ``T_CA`` applies to its first beat, ``T_WHR`` and ``T_CCS``
  to the next data-out request (ONFI random data output: the die keeps its data output
  state while CE# is high and another die is addressed). A pause taken while a column
  change waited for its first beat resumes with that change (06h form for two planes); a
  pause taken after a change's last beat issues the change again.
* Bound: per boundary at most one poll per other die and one start; after a resume no
  start until the first request of the next sector has been issued. Starts are inserted
  only while at least two sectors of the output are left (with one left a start waits less
  than a sector, about what the pause costs in bus time); status polls are inserted also
  at the boundary before the last sector, so that a die's end of busy waits at most one
  sector. A start that misses the last boundary runs right after the output.
* R/B# checks during a data output: a die that waits for a status poll checks its
  synchronized R/B# every cycle while a data output runs (running or paused), once the
  first check of its busy phase (``POLL_FIRST_x``) is past; a check costs no bus time.
  Its poll request is then up for the first boundary after R/B# instead of up to
  ``POLL_INT`` later. Outside data outputs the checks keep the ``POLL_INT`` spacing, and
  status reads that find RDY clear are repeated every ``POLL_INT`` as before.

Hazards and how they are kept:

* Receive order: CE# of the outputting die goes high only after every requested byte
  has returned; an inserted job requests at most one status byte, which the PHY adapter
  hands to the sequencer (its request tag marks it) and which has returned before CE#
  switches back, so the adapter receives the sectors, and their descriptors, in the
  walker's order.
* Credits and drops: an inserted job takes no receive credit; a cut plane's descriptors
  are discarded only while the output runs, after the resume.
* Abort: an abort by a tag of the paused read cuts it while it is paused (the bus engine
  matches aborts against the data output job, not the inserted one); the open sector was
  complete at the pause, so the resumed output discards the plane's remaining
  descriptors without a column change.
* Channel reset: it is not started while a job runs; the arbiter offers no insert once a
  timeout is being handled (a die's poll is withdrawn when its timeout expires), and the
  flush waits for the paused output to resume and finish (its ``DATA_DONE`` queued), as
  for any running job. An inserted two-plane read start whose die stays busy after 32h
  ends at that die's timeout (see Timeout and channel reset), so the output resumes.

The extra bus time of one insert is the CE# switch twice (``T_CH``, one cycle,
``T_CS``), ``T_RHW``, the inserted job (a read start: seven command and address beats,
``T_CA`` apart, with two planes the wait for R/B# after 32h and seven more beats; a poll:
one or four beats, ``T_WHR`` and one byte; an erase: five or nine beats; set features:
two beats, ``T_ADL`` and one data-in cycle) and the column change (four or seven beats,
then ``max(T_WHR, T_CCS)``), about 150 cycles for a read start at the reset timings
against a sector's data output of about 290 (t = 72, datacenter).

R/B#-to-poll time. With the R/B# checks above, a busy period that ends during another
die's data output is polled after (also when the die's suspend start job was waiting for
the bus at the R/B# edge: it is withdrawn a cycle later, see Events): the R/B#
synchronizer latency (``CH_RB_LAT``, four cycles from the pin to the die context), the
rest of the sector in progress when the die context sees R/B# high (a poll cannot go
before that sector's end), the CE# switch with ``T_RHW`` (about 50 cycles at the reset
timings), and about 108 cycles for each other die's poll that goes first at that boundary
(its CE# switch, four beats, ``T_WHR`` and the status byte; ``chan_bus_poll_dc``, last
phase). An insert under way at the R/B# edge delays the poll only by the rest of that
insert: the poll runs in the same pause, or at the boundary right after the CE# switch
back.

The requirement set for it is one sector's output time plus ``POLL_INT``. A sector's
output time is read as the time its output actually took on the bus, from its first to
its last data-out request beat (the PHY model measures it): when data-out waits for
receive credits (the PHY adapter's receive FIFO drains slower than ``PHY_BEATS`` bytes per
cycle), a sector takes longer than ``ceil(A(t) / PHY_BEATS)`` cycles, and the poll still
cannot be inserted before its end. The bound checked for every poll is therefore ``T_s +
POLL_INT + 4``, with ``T_s`` the measured output time of the sector in progress when the
die context sees R/B# high (R/B# plus the four cycles of the synchronizer; the next sector
when that moment falls between two sectors or in a pause), and 4 for the synchronizer. From
R/B# to that sector's end is at most ``T_s + 4``. At the full rate ``T_s`` is 290 cycles
(datacenter, t = 72) and 134 (boot, t = 8): nominal bounds 358 and 202. The bound holds
for the first poll at a boundary (it comes about 50 cycles after the sector's end, below
``POLL_INT``). It does not hold, by design, for a later poll at the same boundary when its
die was seen ready within about the first 90 cycles of the sector (datacenter, reset
timings): it comes about 108 cycles after the poll before it. Polls go oldest request
first, so this hits only dies whose busy periods ended within that window of each other.

Measured (PHY model poll records, from R/B# high, or the die's first check when later, to
the 70h/78h command; bound: measured sector + ``POLL_INT`` + 4, nominal: full-rate sector +
``POLL_INT`` + 4):

============================  =====  =====  ================================================
Test                          polls  worst  remark
============================  =====  =====  ================================================
``chan_bus_poll_dc``          7      302    none above the bound or the nominal 358; three
                                            polls due in one sector at one boundary: 106,
                                            204, 302
``chan_bus_poll_boot``        3      163    none above the bound or the nominal 202
``chan_bus_poll_rand_dc``     13     278    none above the bound or the nominal
``chan_bus_poll_rand_boot``   7      451    none above the bound; 5 above the nominal
                                            (slow buffer port: credit waits in sectors)
``chan_susp_poll_dc``         2      58     die 0's suspend start waiting for the bus at
                                            its R/B# edge (program, erase): 58 and 56
                                            against 358
``chan_susp_poll_boot``       2      166    the same: 166 and 164 against 202
``top_poll_lat_boot``         7      173    none above the bound or the nominal 202
``top_poll_lat_dc``           173    337    none above the bound or the nominal 358 (the
                                            sectors waited for all at the full rate, 290)
``top_susp_poll_boot``        6      165    die 0's suspend start waiting for the bus at its
                                            R/B# edge (program); ``_erase_boot`` 10 polls,
                                            worst 182; bound 202
``top_susp_poll_dc``          8      303    the same at t = 5 (bound 329); ``_erase_dc`` 10
                                            polls, worst 285
============================  =====  =====  ================================================

Top-level figures of the inserts: random 4 KiB reads of programmed pages at t = 40, one
outstanding per die (``top_acc_dq_dc``, make test-long on this RTL), keep every channel's
DQ bus between 68.0 % and 72.4 % busy over 20,000 cycles, below the specification's 80 %
(the completion path's round trip limits it, not the bus: README, Targets missed);
two-plane 16 KiB cache reads across 32 dies (``top_acc_read_dc``, make test-long on this
RTL) deliver 28.02 bytes per cycle in the steady window (middle half of the data) and
26.27 over the whole run (the specification asks for 26). In both, a die's next read
arrives while another die's output runs, and its tR overlaps that output. In the channel
bench, where every die's next read is already queued (``chan_dq_busy``), the inserts cost
bus time instead (see Interleaving).

CE# and timing rules
--------------------

The bus engine keeps the last die's CE# low after a job. A job for another die waits until
every requested byte has returned and ``T_CH`` cycles have passed since the last beat,
raises CE# for at least one cycle, lowers the new die's CE# and counts ``T_CS`` before the
first beat. At most one CE# is low at any time.

Each timing register is applied as a minimum distance between beat cycles (a beat in
cycle ``c`` and the next in ``c + d`` need ``d >= T``):

============  ===========================================================================
Register      Applied
============  ===========================================================================
T_CA          any write beat (command, address, data) to the next command or address
              beat; also before the first data-in beat
T_ADL         last address beat to the first data-in beat (program data, feature bytes,
              the data after a change write column)
T_WHR         last command or address beat to the first data-out request
T_CCS         change column confirm (E0h) to the first data-out request; last column
              address beat of a change write column (85h) to the next data-in beat
T_RR          start of the data-output job (the die was seen ready) to the first request
T_RHW         last requested byte returned (receive path idle) to the next write beat
T_CS          CE# low to the first beat
T_CH          last beat to CE# high; CE# rises only after every requested byte has
              returned
T_WB          last command beat to R/B# trusted: every R/B# check, and a suspend, waits
              ``T_WB + 4`` cycles (PHY input flop, two-flop synchronizer, one cycle
              margin)
T_FEAT        set features and get features: first busy check after the operation
T_RST         reset operation: first check after FFh; channel reset: wait after the last FFh
POLL_FIRST_*  first busy check after a read, program or erase confirm
POLL_INT      interval between busy checks
============  ===========================================================================

The counters behind these checks saturate at 16 bits; each check is a 16-bit comparison of
a counter register with a timing register.

Command sequences
-----------------

Each row is one beat cycle (command ``C``, address ``A``, data-in ``DI``, data-out ``DO``);
the gaps between rows follow the timing rules above. ``col`` is the column of the first
selected sector of the plane (two bytes, low first), ``row`` the plane's row (three bytes,
low first).

Page read, single plane (START, then XFER after ready)::

   C 00h | A col0 | A col1 | A row0 | A row1 | A row2 | C 30h      (START)
   DO run 1 (T_RR, T_WHR) | C 05h A col0 A col1 C E0h | DO run 2 ... (XFER)

The die's column pointer is at the first selected sector after the read command, so the
first run needs no column change.

Two-plane read::

   C 00h A col A row(p0) C 32h | wait T_WB+4, R/B# high | C 00h A col A row(p1) C 30h
   per plane: C 06h A col0 A col1 A row0 A row1 A row2 C E0h | DO run | C 05h ... C E0h | DO

Random cache read (``op.cache`` on a read and the die's next read pending with the same
plane mask)::

   A: C 00h A.. C 30h | tR, R/B# high
   C 00h B.. C 31h (B's START) | R/B# high | A's data from the cache register, every run
   with a column change (05h, or 06h for two planes) | A's events
   B (already in the array): R/B# high -> next read pending with cache: C 00h C.. C 31h,
   else C 3Fh | R/B# high | B's data | B's events

Page program (two-plane: 11h confirm on plane 0, wait T_WB+4 and R/B# high, then plane 1
with 10h; cache program: 15h instead of the last 10h)::

   C 80h A col0 A col1 A row0 A row1 A row2 | DI ... (T_ADL, 4 beats per cycle) | C 10h

The address of 80h carries the column of the plane's first selected sector, so the
positions before it are skipped. Only selected sectors are sent: before the first sector
after a hole (an unselected position between two selected ones) the bus engine issues a
change write column, which moves the die's input column within the page register and
keeps the bytes already input::

   ... DI (last group before the hole) | C 85h | A col0 | A col1 | DI (T_ADL, T_CCS) ...

``col`` is the column ``i * A(t)`` of the sector after the hole. The unselected columns
stay erased (FFh): the first command of a program clears the plane's register. A hole
costs the 85h sequence (three beats ``T_CA`` apart, then ``max(T_ADL, T_CCS)`` before the
next data beat) instead of ``A(t) / PHY_BEATS`` data cycles. With opcode table entry
``CHG_WCOL`` disabled, the data of a plane runs from its first to its last selected sector
and every hole sends ``A(t)`` bytes of FFh instead (a fill position's descriptor reads no
slot). Each slot is freed (``free_o``, ``prog = 1``) once the PHY adapter has read the last
word of its sector area from the buffer (see Program slot frees below), so a page's first
slots free while its later sectors are still being sent.

Program slot frees
------------------

A program's slots are held from the reservation until the data of each has left the
buffer. The sector walker pushes each selected sector's slot into the channel's free queue
(``PLANES * SPP`` entries) in the cycle it hands the sector's descriptor to the PHY
adapter's transmit path; fill positions push neither. The adapter reads the descriptors'
areas in order and reports each slot whose last word has returned from the buffer (the
area's words are then in its staging FIFO or already unpacked); the sequencer counts the
reports and releases that many entries from the head of the free queue, one free per cycle
through ``free_o``. Because both sides keep descriptor order, the n-th report names the
n-th slot queued. Ordering and liveness:

* Never before the data was read: a slot is released only by its own read report, which
  comes with the response of its last word; the adapter reads each area once and never
  goes back to the buffer for it, so nothing reads the slot after its free. A free
  reaches the buffer manager, then the scheduler's next reservation, then a DMA fetch from
  host memory before anything writes the slot again, all after the read.
* Exactly once: each queued slot has exactly one read report (one descriptor per selected
  sector, every descriptor taken by the adapter whole), and each entry leaves the queue
  once. A program's data input is one bus job that always runs to its last confirm: a
  channel reset waits for the running job and for the walker before it flushes the die
  contexts, so a reset that comes in the middle of a data input (another die's timeout)
  still sees every slot of the program read and queued for release; the flush does not
  touch the free queue, whose releases complete after it. Programs are not cut by an
  abort.
* Programs flushed before their data input: a program that a channel reset flushes while
  it waits in its die's pending register (for instance a cache program's follower) or
  while its start job waits for the bus has pushed nothing and freed nothing, and no other
  unit frees a chain that the scheduler cuts at ``RESET_DONE``. At the flush the sequencer
  notes every such program (per die: the running program whose start job was not granted,
  and the pending program); their operations stay readable in the die contexts, since no
  operation is accepted until ``RESET_DONE``. After the flush the sector walker walks each
  noted chain in free-only mode, one program at a time: next-slot lookups through its
  lookup port as in a data input (plane 1's chain from ``head_slot_p1`` for a two-plane
  program merged from two commands), each slot pushed into the free queue and released
  at once, no descriptor to the PHY adapter. A slot is pushed only after the lookup of
  its successor has been answered (or when it is the last of its chain): once freed, it
  may be reserved and linked again at once. One slot thus frees per lookup round trip
  (at most ``PLANES * SPP`` slots per program, two programs per die), which runs beside
  the FFh jobs and ``T_RST``. At the flush every queued slot is released already (the
  last data input ran to its confirm), so releasing these at once keeps the queue order.
  A program granted its start job before the flush is not noted: its data input ran to
  its confirm and freed every slot. So every slot of a program is freed exactly once, by
  its read report or by the free-only walk, and never both (``chan_reset_pend``).
* Cache program chains: the next page's data input is a job of its own, started after the
  previous page's confirm; its slots free as it is sent, while the previous page is in the
  array. Change write column holes push nothing and read nothing, so they never shift the
  order. A status failure is reported after the confirm, when every slot of the program
  has been freed: the channel never sends a page's data twice (the failed program
  completes with its status; the host still holds the data).
* Progress: the queue has room for a whole two-plane page and frees leave it at one per
  cycle whenever the buffer manager's free port is ready, which never waits for a
  reservation (buffer manager chapter, Liveness); the walker waits for queue room only
  while the adapter still reads the earlier entries, whose reports release them.

A page thus frees its slots while it is sent: during a two-plane data input of 8,834
cycles (datacenter, ``t = 40``) its 32 slots return about one per 276 cycles, and the next
page of the channel can reserve and be fetched before the current one has reached its
confirm.

Cache program (``op.cache`` on a program; the die's next program follows it)::

   A: C 80h A.. DI.. C 15h | R/B# high (cache register free; A still in the array)
   B: C 80h B.. DI.. C 15h (or 10h) at once | R/B# high, status: A finished, FAILC
      -> A's OP_DONE | ... B as A, or (10h, or no next program) status until ARDY

The die moves B into the page register only after A's array program has ended, so the
first status read with RDY after B's confirm finds A finished; its pass/fail is FAILC of
that read (FAIL and ARDY then belong to B). A cache program whose next program has not
arrived when its cache register is free is polled for ARDY (first ``POLL_FIRST_P`` later,
then every ``POLL_INT``), and ends with FAIL of that read; the next program, if it arrives
meanwhile, starts at once. The last program of a chain (10h) keeps R/B# low until its own
page is programmed, so its status read has ARDY set. An operation of another kind waits
until the cache program has ended.

Status bits used (the ONFI read status definition): RDY set means the die takes a
command (for a cache program: the cache register is free); ARDY set means the array is
idle as well. FAILC is the pass/fail of the program issued before the last one and is
valid with RDY set; FAIL is the pass/fail of the last program and is valid only with
ARDY set. So a cache page's result is FAILC of the first status read with RDY after the
next page's confirm, the result of the last page of a chain is FAIL of a read with ARDY
set in every plane polled, and FAIL of a read with ARDY clear is never used (the die model
reads it as 1).

Read and program pipelines, measured in the channel bench with one die, chains of six
full pages, t = 40, the timing registers at their reset values (first polls at half the
array time), steady state over pages 1 to 5 (``DATA_DONE`` to
``DATA_DONE``), datacenter configuration:

===================  ========  ======  ======  =============  ===========================
Chain                transfer  array   sum     time per page  test
===================  ========  ======  ======  =============  ===========================
program, one plane   4,417     11,020  15,437  11,043.0       ``chan_cache_prog_pipe_dc``
program, two planes  8,834     11,020  19,854  11,070.0       ``chan_cache_prog_pipe_dc``
read, one plane      4,416     11,020  15,436  11,021.5       ``chan_cache_read_pipe_dc``
read, two planes     8,832     11,020  19,852  11,026.0       ``chan_cache_read_pipe_dc``
===================  ========  ======  ======  =============  ===========================

Transfer is the PHY model's count of data-in (program) or data-out (read) cycles per page;
array is the die model's tPROG or tR (5/4 of a two-plane page's transfer). The tests
check the time per page against 1.10 x max(transfer, array). In the boot configuration
(``_boot``, array time twice the two-plane transfer: a 2 KiB page's data is short against
the fixed command, column change and status time of a page) the time per page is within
3% of the array time (see the channel test plan).

Other operations::

   block erase       C 60h A row0 A row1 A row2 [C 60h A row(p1) x3] C D0h
   reset             C FFh                      (first check after T_RST, then 70h)
   read ID           C 90h A feat_addr | DO 4 bytes (result, first byte in [7:0])
   read status       C 70h | DO 1 byte
   set features      C EFh A feat_addr | DI P1 P2 P3 P4 (one cycle)   (busy T_FEAT, 70h)
   get features      C EEh A feat_addr | busy T_FEAT, R/B# high | DO P1..P4 (T_RR)
   suspend / resume  C SUSPEND / C RESUME (table entries 20, 21)
   status poll       C 78h A row0 A row1 A row2 | DO 1 byte   (or C 70h | DO 1 byte)
   retry re-read     page read as above (the read level is set before it by the die
                     scheduler's own set features operation)

Two-plane erase uses the 60h-row-60h-row-D0h form (the opcode table has one erase
confirm). Suspend runs only with ``CTRL.SUSP_EN`` and both the suspend and resume entries
enabled; the die must be in the busy phase of a program or erase.

Busy tracking and polling policy
--------------------------------

After a confirm the die is checked first ``max(POLL_FIRST_x, T_WB + 4)`` cycles later
(``T_FEAT`` for features, ``T_RST`` for reset, ``POLL_INT`` for suspend, for an
operation resumed or taken over in a cache read, for a cache program and for the program
that follows one), then every ``POLL_INT`` cycles; while a data output runs, a die whose
busy phase ends with a status read checks in every cycle once its first check is past
(see Jobs between data output sectors). A check costs no bus time while the
die's synchronized R/B# is low. With R/B# high:

* read, get features: the die is ready; its data output job follows (no status command,
  which would also leave the die in status mode);
* program, erase: a POLL job reads status 78h with the row of the first plane; with RDY
  set, a two-plane operation reads 78h for the second plane; FAIL of each plane gives
  ``fail_planes``; without RDY the next check is ``POLL_INT`` later. When entry
  ``READ_STAT_EN`` is disabled the poll is 70h and ``fail_planes`` is the plane mask on
  FAIL;
* cache program (15h): R/B# high means only that the cache register is free. The next
  program starts without a status read; after its confirm the status reads cover the
  planes of both programs, and FAILC gives the previous program's ``fail_planes``. With no
  next program, status reads continue until ARDY is set in every plane's read (a read with
  ARDY clear does not count its FAIL); the first check after a cache program's confirm,
  and after the confirm of the program that follows one, is ``POLL_INT`` later;
* reset, set features, suspend: one 70h status read per check.

Status polling alone (with R/B# never consulted) is not used: a status read takes the bus
for about ``T_CA * 4 + T_WHR + T_RHW`` cycles, and polling every ``POLL_INT`` cycles while
other dies transfer data would cost far more bus time than the per-die R/B# lines, which
the PHY interface provides for every die.

Interleaving
------------

While a die is in tR, tPROG or tBERS, its context holds no bus request, so the other dies'
jobs run, and a status poll, a read start or a short start may run between the sectors of
another die's data output (see above). With random 4 KiB reads, one stream per die and the next read of each die already
queued (four dies, datacenter, t = 40, tR = 4,000 cycles, ``chan_dq_busy_dc``), the
channel bench measures the DQ bus busy 84.3 % of 20,000 cycles after the first data: each
read costs its 1,102 data-out cycles plus the command and gap time. In that bench every
die's tR already overlaps the other dies' outputs, so an inserted start only moves the
start earlier and its pause costs bus time; inserts pay where a die's next read arrives
while another die's output runs (the top-level DQ busy and read acceptance tests).

Data output
-----------

The sector walker emits one descriptor per selected sector (plane 0 first) with its
column, plane, whether it opens a run of contiguous sectors and whether it is the plane's
first; it prefetches the slot chain (head slot, then one next-slot lookup at a time, two
slots ahead). The bus engine issues a column change before each run (see above) and then
requests ``PHY_BEATS`` bytes per cycle, one receive credit per cycle; the last cycle of a
sector area requests only its remaining bytes, so a cycle never spans two sectors and
contiguous sectors follow without a gap. With a sector's first request the bus engine
passes its descriptor (slot, tag, sector index ``plane * SPP + i``, t, expected address tag
of global die ``CH * DIES_PER_CH + ldie``, scrambler seed) to the PHY adapter, which
queues the decode job when the last word has landed.

Receive credits: the receive FIFO of the PHY adapter has 16 entries of one PHY cycle; the
credit counter starts at 16, a data-out cycle spends one, the adapter returns one per
entry it drains. A returned byte always has room; no back-pressure exists on the PHY.

DATA_DONE of a read is reported when its last data-out request has been issued; OP_DONE
follows with ``nstat`` = E0h (ready, array ready, not write protected): no status is read
for reads (see the policy above).

Abort by tag
------------

An abort whose tag is ``op.tag[p]`` of a running read cuts plane ``p``: a data output in
progress stops at the next cycle boundary (the cycle after the abort pulse issues no
request), the sector being read is closed by the PHY adapter with a dropped decode job
after its requested bytes have drained against their credits, and the plane's remaining
sectors are discarded: each of their descriptors goes to the PHY adapter as a drop
descriptor (taken only with room in its queue), so that its slot gets a dropped decode
job. An abort that arrives while the read waits (pending or in tR) cuts it before its
data output (every sector discarded). The read still ends with DATA_DONE and OP_DONE. The
PHY adapter marks dropped the decode jobs of a tag aborted since the tag's last operation
started on the channel. So every selected sector of the read has exactly one decode job
and one sector result, and the recovery engine frees every slot.
Programs, erases and other operations are not cut: a program finishes and reports its
real status.

Timeout and channel reset
-------------------------

Each die context counts every wait for its die down from the limit of its operation's kind
(``TMO`` read, program, erase, reset, other):

* the busy phase after a start job, from the end of the job;
* the wait for R/B# inside a two-plane read or program start after the first plane's
  confirm (32h, 11h; also in a cache read's 31h start and in a start inserted into another
  die's data output), from the first cycle of the wait, with the read or program limit. The
  busy phase after the job's last confirm then has the full limit again.

Expiry is checked in the busy phase between bus jobs and in the wait inside a job. A job
that times out in its wait ends without another beat: its remaining command and address
steps are skipped, and a program's remaining data (its second plane) is taken from the PHY
adapter's transmit FIFO and not sent, so every slot of the program is read and freed as
for a data input that ran to its confirm (the program reports no ``DATA_DONE``). An
inserted read start ends so, and the data output it paused resumes. The channel then:

1. reports ``IDN_EV_TIMEOUT`` with the timed-out operation (lowest die when several);
2. stops granting jobs, waits for the running job to finish, for every read whose data
   output ran to queue its ``DATA_DONE`` (its sectors landed: the scheduler must not run it
   again) and for every program or erase whose last confirm was issued to queue its
   ``DATA_DONE`` (its page or block is in doubt: the event reaches the recovery engine
   before the ``RESET_DONE``, so before the scheduler's ``CUT`` of its tag;
   ``chan_reset_confirm``), then flushes every die context (running, pending, suspended);
3. issues FFh to every die of the channel in turn, waits ``T_RST`` after the last; in the
   meantime the sector walker frees the slots of every program flushed before its data
   input (see Program slot frees), one free-only walk after the other (the FFh jobs do
   not use the walker);
4. once ``T_RST`` has passed, every free-only walk has ended and the free queue is empty,
   reports ``IDN_EV_RESET_DONE`` (same die and tags) and accepts operations again. The
   sequencer then holds no program slot of the channel (asserted).

Operations flushed in step 2 get no further event: the scheduler treats every operation
of the channel without OP_DONE as interrupted.

Events
------

``op_ev_o`` is a one-cycle pulse; a four-entry queue serializes the dies' events (channel
reset events first, then the dies in index order; a die holds its event until queued).

==============  ===============================================================
Event           When
==============  ===============================================================
DATA_DONE       read: last data-out request issued; program: last confirm issued; erase:
                confirm (D0h) issued. A channel reset never drops one that is owed
OP_DONE         operation finished; ``nstat`` final status (FAIL ORed over planes),
                ``fail_planes``, ``result`` (ID bytes, status byte, features). A program's
                OP_DONE, cache program included, means the page is in the array and its
                status is valid
SUSPENDED       suspend: status RDY after the suspend command
RESUMED         resume command issued
TIMEOUT         limit of a wait for the die reached (busy phase, or wait inside a start)
RESET_DONE      channel reset finished
==============  ===============================================================

The OP_DONE of a cache program comes after the DATA_DONE of the program that follows it.
A suspend or resume carries the tags of the program or erase it acts on. A suspend with
nothing to suspend (the operation has ended, or suspend is not enabled), or a resume with
nothing suspended, is dropped without an event, so no event of it can be taken for the
program's own. A pending suspend waits until the die's program or erase is in its busy
phase between status reads and R/B# shows it: the suspend is taken only once ``T_WB + 4``
cycles (``CH_RB_LAT``, the R/B# synchronizer latency) have passed since the job that began
the busy phase ended (the start job with the confirm, or the resume), and only while the
die's synchronized R/B# is low. Its start job then waits for the bus like any other (behind
another die's program data input or data output, between whose sectors a suspend is not
inserted). While it waits, the die context watches the die's synchronized R/B# in every
cycle, and the bus engine checks it again in the job's command step: the suspend command
goes out only while it is low. A die whose synchronized R/B# is high, at any of these
checks, has finished or is about to be polled, and the suspend is dropped: no suspend
command and no event; the program or erase stays, or becomes again, the die's running
operation in its busy phase, with its poll and timeout timers where they were (no command
reached the die, so R/B# stays valid); its next check reads its status and it ends with its
own ``OP_DONE``. A suspend dropped while its start job waits withdraws the job request in
the cycle after the synchronized R/B# shows high, unless the job was granted in that first
cycle (the die context registers R/B# for it, which keeps the R/B# input off the request's
path through the arbiter to the bus engine; a die that shows ready stays ready until its
next command, and none reaches it while its suspend waits): the die then asks for its status
poll at once, which the arbiter may insert at the next sector boundary of a data output and
grants first once the bus is idle, so such a die is polled as any die that waits for a poll
(R/B#-to-poll time). Only a suspend whose job is granted in that first cycle or before
R/B# rises, and whose command step then finds R/B# high, is dropped in the command step; it
has cost the job's CE# switch. Left open by design: R/B# rising within
the synchronizer latency before the suspend command is sent, when the suspend reaches a die
that has just finished (the die scheduler chapter, Suspend, events and channel reset).

DQ busy
-------

``dq_busy_o`` is high in every cycle in which the PHY interface carries at least one
``we`` or ``re`` beat (command, address, data-in or data-out request), registered with the
PHY outputs.

Assertions
----------

Bus engine: beats only with CE# low; credits before data-out; descriptor queue room and
receive descriptors stable; walker idle at start; short returns only while waiting for
them; job handshake; CE# die changes only while every CE# is high; an inserted job is an
insertable job (poll, read start, short start) of another die taken during a data output,
a poll when only one sector is left; at most one poll per die and one start per boundary;
no request, discard, descriptor take or cut while a data output is paused, and no credit,
descriptor, walker start or transmit FIFO read by the inserted job; a resumed output
issues a column change before its next data-out request; a wait for the die inside a job
lasts at most the read or program limit (plus four cycles); no beat after a timeout in
such a wait; a suspend command only while its die's synchronized R/B# is low, and a
suspend job that sent none says so in its result. Sequencer: an inserted job is an
insertable job that its die requests and is granted; while a poll of a die not yet polled
at the boundary waits, the inserted job is such a poll; the oldest waiting poll is one
die; one grant at most, and none while the channel reset's flush runs (the die contexts'
requests are not gated by it). Timing counters: one beat kind per cycle, column change
(E0h, or the last column beat of 85h) only on a command or address beat. Data output:
descriptors taken only when offered, no request together with a command or address beat.
Die context: pending register push only when empty; grants only with a request; job
requests stable until granted (only the cut planes of a read grow, a timeout withdraws a
poll, a die that shows ready withdraws its suspend start, and only then); results only for
the running job of this die (also after its timeout in the job's wait); a wait inside a
job only while the die's job runs; a suspend taken only from a program or erase, ``T_WB +
4`` cycles or more after the job that began the busy phase, with R/B# low; a suspend job
without its command, or a suspend start withdrawn, only for the suspend of the die's
suspended operation, which is then back in its busy phase; events stable until taken; no
flush while a ``DATA_DONE`` waits to be queued. Sequencer: operation die in range and
stable; frees stable; released slots queued and a read report only for a queued slot not
yet released; a slot freed only after its read report and read once per free (no program
slot freed twice); at a plane's confirm (or its step skipped after a timeout) every slot
of the plane has been read; at the end of a program's data input the walker is idle and
every slot of the program freed or released in the queue; jobs taken when offered; reset
results only during the channel reset. Walker: start when idle, slot queue room, lookup
responses expected, handshake stability. Arbiter and credit counter (common cells):
one-hot grants only to requesters, fairness; no take without credit, no overflow.
Configuration checks (``$fatal`` in if-generate blocks at elaboration): configuration
legal, dies per channel and channel index in range, page and sector area within the column
and area counters, four PHY beats at least (features and ID in one cycle), die index of a
die context in range.

Choices where the specification leaves room
--------------------------------------------

* Busy detection by R/B#-qualified status polling as above; reads and get features are
  never status-polled and report ``nstat`` = E0h.
* Single-plane reads output their first run without a column change; every other run, and
  every run after a cache read command, gets 05h-col-E0h; two-plane reads use
  06h-col-row-E0h for the first run of each plane.
* Two-plane read and program wait for R/B# high after the first plane's confirm (32h, 11h)
  with the bus held, at most until the operation's timeout; two-plane erase is 60h-row-60h-row-D0h.
* Holes in a program's sector mask are skipped by change write column (85h, two column
  cycles: the column within the page register of the plane last addressed); with that
  entry disabled they are sent as FFh.
* Cache programs are pipelined one page deep: the next program's data input overlaps the
  previous page's array time; the previous page's status is FAILC of the first status read
  with RDY after the next confirm. A suspend is not taken during a cache program.
* A status poll, a read start or a short start (erase, reset of one die, get or set
  features) of another die runs between two sectors of a data output (one per sector
  boundary; starts with at least two sectors of the output left, polls with at least one;
  polls first), and the output resumes with a column change; program data input and data
  outputs are not inserted. During a data output a die that waits for a status poll
  checks R/B# every cycle. Polls also go first while the bus engine is idle.
* Program slots are freed one by one as the PHY adapter has read each sector's last word
  from the buffer, before the plane's confirm (the data goes to the die from the
  adapter's staging and transmit FIFOs).
* DATA_DONE of a read is sent after its last request, before the last bytes have landed.
* The first check of an operation that takes over after a cache read command, a resume or
  a suspend is ``POLL_INT`` after it; the timeout of a cache-read operation restarts when
  it takes over.
* Slot chains: a read, and a two-plane program of one command, have one chain (plane 0
  sectors, then plane 1). A two-plane program merged from two commands (``tag[0] !=
  tag[1]``) has one chain per plane; plane 1's chain starts at ``head_slot_p1``.
* Raw reads queue decode jobs like other reads (``t`` as given, no descrambling) with the
  job's ``raw`` flag set, so the codec reports them without decoding.
* A retry re-read (``op.retry``) runs as a plain page read of its failed sectors; the
  channel issues no set features for it. The read level is set only by the die scheduler's
  set features operation of the attempt (issued while the retry feature address is
  enabled), whose events the recovery engine sees, so every level written to a die is one
  that the done request restores. (An earlier form also wrote ``retry_tab[retry_idx]`` in a
  set features prefix of the re-read itself, even with the retry feature address disabled,
  which left a die at a retry level that nothing restored.)

Die scheduler
=============

``idn_sched`` takes validated commands from the front end (credited per die), keeps them per
die, and hands NAND operations to the channel sequencers. Files: ``idn_sched`` (top, command
store, retry lookup, program fetch), ``idn_sched_die`` (one per die: the entries and their
updates, credits, CUT events), inside it ``idn_sched_cam`` (block CAM, dependency, age and
merge matrices), ``idn_sched_sel`` (entry classification, reservation choice, candidate
selection), ``idn_sched_dst`` (die state: active program or erase, suspend, cache follower,
channel reset) and ``idn_sched_retry`` (the retry sequence of the die), ``idn_sched_res``
(reservations),
``idn_sched_bld`` (channel arbitration, operation builder), ``idn_sched_evq`` (events to the
recovery engine), ``idn_sched_pkg`` (local types).

Structure
---------

* **Command store**: an ``idn_ram_tp`` of ``NUM_TAGS`` commands, written at acceptance, read
  when an operation is built (sector masks, feature bytes), when a program fetch is sent and
  when a retry request is completed. Its read port serves the builder, then fetches, then
  retries (fixed priority; every client waits at most a few cycles).
* **Die engine**: ``DIE_Q_DEPTH + 4`` entries. The extra four hold operations that left the
  queue (credit already returned) but are still on the die: an operation of up to two tags
  and its cache follower, or a read run while a program is suspended. An operation is
  dispatched only if the in-flight entries stay within four, so a new command always finds a
  free entry. An entry whose credit was returned stays counted while it waits to run again
  after a channel reset and adds nothing when it is dispatched again; a ready read that would
  exceed the bound is passed over for one that fits. Per entry: state, tag, kind, planes,
  block, page, t, raw, sector count, head slot, pairing, credited, interrupted, data-done
  flags. Three matrices: dependency (``dep[i][j]``: i waits for j), age and merge.
* **Block CAM**: in the cycle a command is accepted, its die engine compares it with all of
  its entries (queued and in flight) and records a dependency on every older entry to the same
  block with an overlapping plane mask. Reset, read ID, read status, set and get features are
  die-wide and depend on, and are depended on by, everything of the die. A freed entry clears
  its column. An entry is eligible when its row is zero; rows never gain bits, so eligibility
  never goes back. The same compare fills the merge matrix: same kind (read or program),
  block, page, t and raw, both single-plane on different planes.

Entry states
------------

``QUEUED`` -> (read: reservation) ``RESV`` -> ``READY`` -> ``PRES`` (taken by the builder)
-> ``ISSUED`` (accepted by the channel; credit returned) -> free on ``OP_DONE`` or
``TIMEOUT``. Programs: ``QUEUED`` -> ``RESV`` -> ``FETCH`` (slots held, data being fetched)
-> ``READY`` on ``prog_ready`` -> ``PRES`` -> ``ISSUED``; ``FETCH`` -> ``CUT`` on ``prog_ready``
with ``prog_ready_err`` (the fetch failed on an AXI error or was aborted; the DMA has already
freed the program's slots). Erase and die-wide operations go
from ``QUEUED`` straight to ``PRES`` once eligible. ``SUSP``: program or erase suspended.
``CUT``: removed; freed when its CUT event is taken.

Reservations
------------

One reservation is outstanding at the buffer manager at a time. A die asks for one read at a
time: its oldest eligible read, merged with its two-plane partner if one is queued (one chain
for both tags, plane 0 sectors first), only while the die could run it soon (idle, suspended,
busy with a read, or busy with a program or erase that may still be suspended). Programs
reserve in command order from an order FIFO (``NUM_TAGS`` entries; a head whose entry was
cut is dropped). A program does not ask while it depends on a read without slots: that read
needs the reservation port, which a program waiting for quota would hold (deadlock). Reads
and programs alternate when both wait. A granted program chain becomes one
``idn_prog_fetch_t`` per tag. During a retry sequence a die asks for no read, except for the
read owed as the follower of a cache read: the sequence waits for the die to be quiet, which
it is not until that follower has run.

Dispatch
--------

Each die offers one candidate; the builder picks round-robin over the dies whose channel
output register is free and whose channel is not in reset, a read first within a channel.
Per die, in order:

1. Cache follower owed (the last operation had ``cache`` set): only an operation of that kind.
2. Retry sequence active: its next operation once the die is quiet; a suspended operation is
   resumed first.
3. Die busy: a ``SUSPEND`` when a read is ready and suspend is allowed (``susp_en``, the
   suspend and resume opcodes enabled, the operation ran ``susp_min_run`` cycles since issue
   or resume, fewer than ``susp_max`` suspends, not part of a cache chain).
4. Die suspended: ready reads one at a time (no cache), at most four per suspend; then
   ``RESUME`` when no read is reserved or being reserved.
5. Idle: the oldest ready read; else, while the oldest eligible read is being reserved,
   nothing (reads first; bounded to 255 cycles); else the oldest ready program (merged with a
   ready partner; a program waits up to 255 cycles for a partner whose data is coming); else
   the oldest eligible erase or die-wide operation.

Cache policy: a read (program) gets ``cache`` when another eligible read (ready program) of
the die exists and no retry is pending; the next operation of the die is then of the same kind.
A merged two-plane program carries two chains, one per tag: ``head_slot`` is plane 0's
chain (``tag[0]``), ``head_slot_p1`` plane 1's (``tag[1]``); the channel switches to
``head_slot_p1`` at the plane boundary. A merged read has one chain for both tags (plane 0
sectors first) and leaves ``head_slot_p1`` at zero. ``feat_data`` carries only feature
bytes.

Suspend, events and channel reset
---------------------------------

Events are routed to the die by channel and ``ldie`` and are buffered per channel (8 entries,
asserted never to overflow) on their way to ``rec_ev_o``. ``DATA_DONE``, ``OP_DONE`` and
``TIMEOUT`` apply to an entry only when their ``kind`` is the entry's: a ``SUSPEND`` or
``RESUME`` that times out carries the suspended operation's tags, and that operation is then
cut by the channel reset. ``SUSPENDED`` and ``RESUMED`` apply
only if their tags match the active program or erase; a stale one is ignored. ``TIMEOUT``:
every operation of the channel that is issued or suspended is marked interrupted and new
operations of the channel are held (an operation already in the output register stays there:
valid/ready forbids withdrawing it; one still being built for the channel is dropped, and its
die offers it again after ``RESET_DONE``). ``RESET_DONE``: interrupted programs and erases become
``CUT`` (the recovery engine completes them with reset-abort); reads whose ``DATA_DONE`` was seen
are complete; other reads and the die-wide operations are ready again on the same slot chain
(re-issued). Operations accepted from the ``TIMEOUT`` cycle on are not interrupted.

Race order (documented): a die timeout in the same cycle as a suspend of that die's program:
the timeout wins. The program is the timed-out operation (or is cut by the reset), the suspend
becomes void (a later ``SUSPENDED`` with its tags no longer matches), and the waiting read is
dispatched after ``RESET_DONE``. A ``SUSPEND`` accepted after the program ended, or during the
reset, is expected to be dropped by the sequencer.

Retry sequences
---------------

The sequence of a die is ``idn_sched_retry``, instantiated in its die engine. A request is
completed from the command store (die, block, page, t, raw) and handed to its die. The die
waits until it is quiet, issues ``SET_FEAT`` (retry feature address,
``retry_tab[retry_idx]``), reserves ``popcount(sect_mask)`` slots, issues the read with
``retry = 1`` and the failed sectors only, then holds the die exclusive until the next
request. ``done`` issues ``SET_FEAT`` of ``retry_default`` and ends exclusivity. A channel
reset during the sequence sets the level again before the re-read and re-issues an operation
of the sequence that the reset cut; one accepted in the ``TIMEOUT`` cycle itself is not cut
(the channel runs it after the reset) and is not issued twice. Two tags retrying on one die
interleave attempt by attempt; every attempt sets its own level and ordinary operations never
run at a retry level.

Program fetch failure
---------------------

A ``prog_ready`` pulse with ``prog_ready_err`` for a tag in ``FETCH`` moves the entry to
``CUT``: the ``CUT`` event goes to the recovery engine (which completes the tag with
``AXI_ERR`` once the DMA's ``DRAINED`` has also arrived, or ``ABORTED`` after an abort) and
the die queue credit is returned when the ``CUT`` is taken. A two-plane partner waiting for it
runs alone; entries that depended on it become eligible.

Abort
-----

An entry in ``QUEUED`` (no slots held or requested) is removed: ``CUT`` to the recovery engine
and its credit returned. Entries holding or waiting for slots, and reads owed as a cache
follower, run on (the channel, codec and DMA see the abort too).

Assertions
----------

Free entry on every insert; in-flight bound; takes only of offered requests; reservation
response only when outstanding; program take only of an allowed head; credit bound per die
(top); per-channel event queue never overflows; valid/ready stability of ``op_o``,
``rec_ev_o``, ``res_req_o``, ``prog_fetch_o``; one-hot builder take.

Test
----

``dv/sched/tb_idn_sched`` (plusargs select the mode; tests ``sched_*`` in both configurations):
random commands to every die against credits, colliding on four blocks and pages, often with
their two-plane partner; a channel model per channel (random latency and back-pressure,
suspend and resume, injected timeouts that reset the channel and drop what it held); models of
the reservation port and DMA; a recovery-side model that runs retry sequences. The scoreboard
checks same-block order at every dispatch, merge fields, reservation before dispatch (count
and ownership of the chain), program data ready, retry table values and that ordinary
operations never run at a retry level, failed fetches (``+ferr_pm``: the program is cut,
never issued, and its credit returned), suspend only when enabled, no second operation to a
busy die except a cache follower or a read of a suspended die, credits, one outcome per
command and the forwarding of every event. A directed phase checks read priority with and
without suspend; one test resets the block under traffic; every test has a cycle watchdog.

Known limits
------------

* Same-block order is kept up to a read's ``OP_DONE``; its retry re-reads run later and are
  not ordered against operations to that block dispatched in between.
* The slots of a read that times out before its data output are not freed by the scheduler.
* A read interrupted by a channel reset after some of its sectors landed is re-issued on the
  same slot chain, although the slots of sectors already delivered may have been freed by the
  DMA in the meantime.
* A retry re-read that is in the channel's output register when the channel times out (or is
  accepted in the ``TIMEOUT`` cycle) is accepted and run by the channel after the reset, at
  the default read level (the recovery engine then sees the attempt fail and may retry).
* Retry requests are completed one at a time: a request for a die whose attempt is running
  holds requests for other dies until that attempt ends.

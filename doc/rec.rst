Recovery engine
===============

``idn_rec`` owns command outcomes: it decides delivery, retry and completion for every tag.
Files: ``idn_rec`` (input queues, input choice, state RAM and forwarding, output FIFOs and
the release sender), ``idn_rec_upd`` (the state update of stage 1, combinational) and
``idn_rec_pkg`` (the state word and the input kinds).

State and pipeline
------------------

The per-tag state is one word of an ``idn_ram_tp`` (``NUM_TAGS`` words): valid, kind, raw, t,
die, pending / failed / erased sector masks of the current attempt, deliveries sent and
acknowledged, corrected bits total (saturating) and maximum, retries used (the current
attempt number), retry policy, and the flags data-out, in-retry, restore running, level set,
AXI error, drained, CUT seen, aborted, release owed, releases outstanding (a 3-bit count),
outcome decided, with status and result. Masks use the descriptor's bit ``16p + i``; a
sector result names the dense index ``p * SPP + i`` and is mapped to its bit (a constant
offset for plane 1). Two stages: stage 0 chooses one input (command snoop, abort, scheduler
event, DMA event, sector result, in that priority) and reads the tag's word; stage 1
(``idn_rec_upd``) updates it, writes it back and pushes outputs. The RAM does not return a
word written in the cycle it is read, so stage 1 takes the word written in the previous
cycle when the tags match (one level of forwarding suffices: older writes are in the RAM). A
merged event (two tags) takes two passes. Suspend, resume and reset-done events need no
state and are consumed directly.

Output FIFOs (four entries) hold deliveries, slot frees, retry requests and completions.
Only a sector result pushes a delivery or a free, so only sector results wait for room in
those two FIFOs; every input waits while the retry or completion FIFO could not take two more
entries. The DMA's events therefore never wait for the DMA to take deliveries (its entries
retire only when their events are taken). The command snoop never stalls (it pushes
nothing), so its four-entry queue cannot overflow.

*Releases.* A release request sets the tag's bit in a ``NUM_TAGS``-bit vector. The lowest
requested tag is sent on the delivery port (``idn_deliver_t`` with ``stop_end``) once the
delivery FIFO is empty and no delivery is being pushed, and is held until the DMA takes it;
the FIFO's output is presented only while no release is. Sector results wait while a release
is requested or presented, so the deliveries ahead of it drain and none is pushed behind it:
a release always reaches the DMA after every delivery of its tag. A request for a tag whose
bit is still set merges with it (one release, one ``RELEASED``). The DMA queues releases
(four) and takes them whatever its delivery entries hold, so a release is taken one cycle
after it is presented and the sector results wait only for the delivery FIFO to drain.

*Unstop.* An abort of a tag with no command needs no release (nothing of the tag is in the
DMA): stage 1 of the abort pass pushes an unstop pulse (``unstop_valid_o``,
``unstop_tag_o``, registered), which ends the DMA's stop state of the tag without an
answer. It is ordered against a new command of the tag: a command snooped before the abort
is taken first (the snoop has priority), so the abort applies to it; a command snooped
later left the front end no earlier than the abort's stage 0 cycle, and the scheduler needs
more than three cycles (die queue, reservation request and response, fetch FIFO) before the
DMA accepts its program fetch, while the DMA sees the stop cleared three cycles after stage
0. So a program of a reused tag is never fetched as stopped.

Attempts
--------

The first read of a command runs with ``retry = 0``; retry attempt ``k`` (``k`` = retries once
its request is sent) runs its set features and its re-read with table entry
``first + k - 1`` (the re-read with ``retry = 1``); the restore of the done request uses
entry ``first + retries``, which no attempt of the command uses (at most 15 attempts). The
channel echoes the operation's ``retry`` and ``retry_idx`` in every event
(``idn_op_ev_t.retry``, ``retry_idx``), so an event names its attempt. A read's
``DATA_DONE``, ``OP_DONE`` and ``TIMEOUT`` count only when they name the current attempt; a
set features event counts as the current attempt's only with its entry, as the restore only
with the restore's entry. A late ``OP_DONE`` of an attempt that ended on ``DATA_DONE``
therefore cannot mark the next attempt's data out.

Rules
-----

* Sector result: clean, corrected, erased -> ``idn_deliver_t`` (erased: all ones, flagged);
  uncorrectable or ``DROPPED`` -> slot freed, sector marked failed. Every selected sector of
  a read attempt has exactly one result: the channel gives the sectors of an aborted read
  that it cut or discarded, or whose decode job came after the abort, a dropped decode job,
  which the codec reports ``DROPPED`` at once. A result for a sector not pending
  (command gone or a repeat), or of a command stopped by an abort or AXI error or whose
  outcome is already decided (a timeout), frees its slot.
* Channel events act on a command only when their ``kind`` is the command's (for a read:
  and the attempt is the current one), except the ``SET_FEAT`` of a read's retry sequence:
  the attempt's ``OP_DONE`` records that the read level was changed (level set) and its
  ``TIMEOUT`` ends the command; the ``OP_DONE`` or ``TIMEOUT`` of the restore ends the wait
  for it and clears level set. Any other event carrying the tag is stale and changes
  nothing.
* Read attempt done when no sector is pending and the data is out (``DATA_DONE`` or
  ``OP_DONE`` of the attempt). Failed sectors with retry enabled, attempts left, the retry
  feature address enabled and the command not stopped: retry request with the failed mask
  and entry ``first + attempt``; the attempt state restarts on those sectors. Otherwise the
  outcome is decided: ``OK`` or ``UNCORR`` with the failed mask (``AXI_ERR`` is kept), and,
  after any retry, a done request restores the default read level. This holds also when
  the retry feature address is disabled during the sequence: the attempt running then ends
  with the outcome the command has.
* Done request: ``restore`` is set when the level was changed by the sequence or the retry
  feature address is enabled; the scheduler runs the restore exactly when ``restore`` is set
  (even if the address is disabled meanwhile, and not when the address is enabled again
  before it takes a request without ``restore``), and the completion waits for the restore's
  end exactly when ``restore`` is set. So the tag is not reused while an operation of it is
  on a die, and disabling the address during a retry cannot leave the completion waiting.
* Program or erase ``OP_DONE``: ``PROG_FAIL`` / ``ERASE_FAIL`` with the failing planes of the
  tag (``tag[p]`` owns plane ``p`` of a merged operation), else ``OK``. Read ID, read status and
  get features: the event's result bytes. ``TIMEOUT``: ``TIMEOUT`` and an error log event
  (die timeout, tag, die). ``CUT``: ``ABORTED`` if the tag was aborted, else ``RESET_ABORT``;
  a program whose fetch failed on an AXI error keeps ``AXI_ERR`` and completes once both the
  scheduler's ``CUT`` and the DMA's ``DRAINED`` have arrived, in either order.
* AXI error (``IDN_DEV_AXI_ERR``): deliveries stop; for a read, its pending sectors are still
  resolved (their slots are freed) and the attempt's data output awaited; a retry sequence
  gets its done request and its restore; then the release; the command completes
  ``AXI_ERR`` after ``RELEASED``.
* Abort: an aborted read completes ``ABORTED`` once its data output ended and every
  sector of the attempt has its result (decoded, or ``DROPPED``); each result's slot is
  freed by the engine (a delivery sent before the abort frees its own slot in the DMA),
  so every slot of the read is freed exactly once, after nothing can write it (a dropped
  job is queued after the last write of its slot), and no result of the command can reach
  a later command of the tag. An aborted program reports its real status (or ``ABORTED``
  after a ``CUT``). An abort of a tag with no command pushes an unstop pulse (see
  Releases).
* Stopped commands: an abort or an AXI error marks a release owed. Once the outcome is
  decided, the release is requested; every later abort or AXI error of the command owes
  another (the DMA may have stopped the tag again after an earlier release). The command
  completes when no release is owed or outstanding: ``RELEASED`` answers a release once
  every delivery of the tag has retired in the DMA, and the release follows the tag's last
  delivery, so no delivery of the command reaches the DMA after the completion, including
  one still in the engine's FIFO when the DMA reported ``DRAINED``.
* An abort that comes after the outcome was decided may cut deliveries in the DMA: such a
  command with a delivery not acknowledged completes ``ABORTED`` (an ``AXI_ERR`` is kept).
* A completion is pushed only when the outcome is decided, every delivery sent has been
  acknowledged (``DELIVERED``; for a stopped command: every release answered), and no retry
  restore is owed or running.

Assertions
----------

Input queues never overflow; outputs never pushed without room; valid/ready stability of
deliveries (and releases), frees, completions and retry requests; a release presented only
while no delivery is queued; a delivery only of a running command and only from a sector
result; a done request carries no sectors; the release count never overflows.

Verification status
-------------------

Lint (Verilator ``-Wall``) of ``lint/harness/idn_lint_rec.sv`` in both configurations.
The unit bench ``dv/rec/tb_idn_rec`` (class-based: queued sources with random gaps for the
codec's results and the scheduler's and DMA's events, pulses for the snoop and aborts,
monitors with random ready back-pressure, a cycle watchdog, fixed seeds) has five directed
tests, each in both configurations; expected values are written out per case from this
chapter:

* ``rec_drained``: a read's first delivery fails on AXI while two are queued in the engine
  (the DMA model takes nothing); ``AXI_ERR`` and ``DRAINED`` arrive; the two deliveries and
  then the release reach the DMA, and the completion (``AXI_ERR``) comes only after
  ``RELEASED``, with no delivery of the tag after it.
* ``rec_faddr_clear``: the retry feature address disabled after an attempt's set features
  completed: the re-read fails, no further retry, a done request with ``restore``, completion
  ``UNCORR`` with the failed mask and one retry only after the restore's end; disabled
  before any set features: a done request without ``restore`` and completion at once.
* ``rec_stale``: a late ``OP_DONE`` and a repeated ``DATA_DONE`` of the first read after the
  retry request: the retry attempt's good sector does not end it before its own
  ``DATA_DONE``; completion ``OK`` after the restore.
* ``rec_axi_retry``: SLVERR (``AXI_ERR``) on the delivery of a retry attempt's sector: the
  attempt's other sector is freed, not delivered; no further retry; done request with
  restore; release; completion ``AXI_ERR`` after both ``RELEASED`` and the restore's end;
  the next command of the die then completes ``OK``.
* ``rec_abort_prog``: a program aborted while it waits for its slots (the DMA model reports
  ``DRAINED``, the scheduler model ``CUT``): release, completion ``ABORTED`` after
  ``RELEASED``; an abort of a tag with no command: one unstop pulse of that tag, no release
  and no completion.
* ``rec_abort_read``: a read aborted at the three points of the abort rule. While the
  channel streams the page out (one sector delivered, the abort, ``DATA_DONE``, three
  ``DROPPED`` results): no release and no completion before the last result, completion
  ``ABORTED`` after ``RELEASED``. While the codec holds the sectors (data out before the
  abort, results after it): no delivery, the completion waits for the last result although
  the data output had ended. While the DMA writes (every sector delivered, one
  acknowledged): release, completion ``ABORTED`` after ``RELEASED``. In each case every
  slot is freed exactly once by the engine except the delivered ones (none of those by the
  engine), one completion, no delivery after it, and a new read of the same tag then
  completes ``OK`` with its own results.

All twelve pass (``dv/tests.txt``, ``bash dv/scripts/run_tests.sh``). Known limits:

* A read that times out after part of its data came out completes without waiting for its
  sector results (a late result is freed as not pending).

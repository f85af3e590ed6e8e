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
AXI error, drained, CUT seen, aborted, on the die (a program or erase, or a copyback's
program, reached the die), release owed, releases outstanding (a 3-bit count),
outcome decided, timed out with results to come, with status and result; for a copyback
also its sector mask, its destination die and its program half (Copyback, below). Beside the
RAM, one
flop per tag says that a sector of the tag's current read attempt landed (see Timeout of a
read). Masks use the descriptor's bit ``16p + i``; a
sector result names the dense index ``p * SPP + i`` and is mapped to its bit (a constant
offset for plane 1). Two stages: stage 0 chooses one input (command snoop, abort, scheduler
event, DMA event, sector result, in that priority) and reads the tag's word; stage 1
(``idn_rec_upd``) updates it, writes it back and pushes outputs. The RAM does not return a
word written in the cycle it is read, so stage 1 takes the word written in the previous
cycle when the tags match (one level of forwarding suffices: older writes are in the RAM). A
merged event (two tags) takes two passes. ``SUSPENDED`` takes a pass for the tags it
names (the program or erase suspended); ``RESUMED``, ``RESET_DONE`` and the other events of
a suspend or resume operation need no state and are consumed directly.

Output FIFOs (four entries) hold deliveries, slot frees, retry requests, copyback outcomes
and completions. Only a sector result pushes a delivery or a free, so only sector results
wait for room in those two FIFOs; every input but the command snoop and the aborts waits
while the retry, outcome or completion FIFO could not take two more entries. The DMA's
events therefore never wait for the DMA to take deliveries (its entries retire only when
their events are taken). The command snoop and the aborts never wait for room: the snoop
pushes nothing, and an abort pass only marks its command stopped (it pushes no retry
request, no copyback outcome and no completion: the pass that last changed the command
already pushed what it decided; asserted). They wait only for each
other (Abort order), so the snoop's four-entry queue and the abort's two-entry queue cannot
overflow.

*Releases.* A release request sets the tag's bit in a ``NUM_TAGS``-bit vector. The lowest
requested tag is sent on the delivery port (``idn_deliver_t`` with ``stop_end``) once the
delivery FIFO is empty and no delivery is being pushed, and is held until the DMA takes it;
the FIFO's output is presented only while no release is. Sector results wait while a release
is requested or presented, so the deliveries ahead of it drain and none is pushed behind it:
a release always reaches the DMA after every delivery of its tag. A request for a tag whose
bit is still set merges with it (one release, one ``RELEASED``). The DMA queues releases
(four) and takes them whatever its delivery entries hold, so a release is taken one cycle
after it is presented and the sector results wait only for the delivery FIFO to drain.

*Abort order.* The command snoop and the aborts are taken in the order they arrived, a
command snooped in the abort's own cycle first: each abort carries the count of commands
snooped up to its cycle (a three-bit wrapping count; at most four are ever queued ahead of
it), and stage 0 takes the abort, before any command, once the count of commands taken
reaches it. So an abort applies to exactly the commands of its tag accepted by the front end
up to the abort's cycle, the rule the DMA's stop state uses (DMA chapter, Stop state and
release): an abort that finds the tag without a command owes nothing (no release, no
answer), and a command of the tag accepted after it is neither aborted here nor stopped in
the DMA, whatever the engine's input queues held. This holds by construction, not by the
latency of the front end, the scheduler or the DMA. ``a_abort_order`` checks that a queued
abort waits only while an older command is queued.

*Completion order.* A tag is accepted again by the front end only after its completion has
been written (front end chapter, Dispatch), and the completion is presented only once every
unit that holds state of the tag's command has dropped it:

* the DMA: the completion waits for every delivery's ``DELIVERED`` or, for a stopped
  command, for ``RELEASED`` (Rules); a stop of the DMA that outlives the command (an abort
  after the completion was pushed, or of an idle tag) ends when the tag's next command is
  accepted, before its first fetch or delivery can reach the DMA;
* the scheduler's retry request port, which reads the die of a request (a tag-indexed RAM
  written at command acceptance) in the cycle it takes the request: a done request without
  ``restore`` is pushed in the same pass as its command's completion, so the engine keeps one
  bit per tag, set when a retry request of the tag is pushed and cleared when the port takes
  it (``retry_valid_o`` and ``retry_ready_i``), and presents the completion at the head of
  its FIFO only while its tag's bit is clear. The port is always ready, so this costs at most
  the retry FIFO's depth in cycles. The bit of a presented completion's tag cannot be set
  again before the completion is taken (the tag has no command until then), so the
  completion's valid/ready stays stable. A done request with ``restore`` needs no such wait:
  the completion waits for the restore's end, an event of the die after it took the request;
* the scheduler's die engines and the channels: the completion waits for the operation's
  ``OP_DONE``, ``TIMEOUT`` or ``CUT`` and for every sector result (Rules).

``a_cpl_after_done_taken`` checks the port order against a record kept apart from the gate
(the tag of every done request without restore from its push to its handshake), and
``a_cmd_tag_free`` checks that a command is snooped only for a tag whose completion was taken
and whose retry requests were taken by the port.

Attempts
--------

The first read of a command runs with ``retry = 0``; retry attempt ``k`` (``k`` = retries once
its request is sent) runs its set features and its re-read with table entry
``first + k - 1`` (modulo 16; the re-read with ``retry = 1``); the restore of the done
request uses entry ``first + retries`` (modulo 16), which no attempt of the command uses (at
most 15 attempts). The channel echoes the operation's ``retry`` and ``retry_idx`` in every
event (``idn_op_ev_t.retry``, ``retry_idx``), so an event names its attempt. A read's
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
  (die timeout, tag, die), with the rule for reads below. ``CUT``: ``ABORTED`` if the tag
  was aborted and its operation never reached the die, else ``RESET_ABORT``. A program
  (or a copyback's program) or an erase has reached the die once its ``DATA_DONE`` (last
  confirm issued: 10h or 15h, D0h) or a ``SUSPENDED`` naming its tag has come (the engine
  records either in the on-the-die flag; the sequencer never loses such a ``DATA_DONE`` to
  a channel reset, and it comes before the reset's ``RESET_DONE``, so before the ``CUT``).
  So an aborted program or erase cut by a channel reset after it reached the die completes
  ``RESET_ABORT`` (its page or block is in doubt), or its real status where its
  ``OP_DONE`` (status poll) came first; ``ABORTED`` only when it never reached the die
  (removed while queued, its fetch failed or aborted, or flushed by a reset before its data
  input or its start job);
  a program whose fetch failed on an AXI error keeps ``AXI_ERR`` and completes once both the
  scheduler's ``CUT`` and the DMA's ``DRAINED`` have arrived, in either order.
* Timeout of a read: a read whose data output began (a decode job of the current attempt was
  accepted, or its ``DATA_DONE`` or ``OP_DONE`` came) may still have sector results on
  their way, in the codec or in the channel. Its outcome is decided ``TIMEOUT`` at the
  ``TIMEOUT`` event (error log event, retry sequence ended: the channel reset restores the
  default level), but it completes only once every selected sector of the attempt has its
  result (delivered, failed or ``DROPPED``), exactly as an aborted read does: results that
  come after the ``TIMEOUT`` free their slots and are not delivered, deliveries sent before
  it must be acknowledged (or, for a stopped command, released), and then the completion is
  pushed. So no result or delivery of the read can reach a later command of the tag, and
  every slot is freed exactly once (by the engine, or by the DMA after a delivery). A read
  whose data never came out completes ``TIMEOUT`` at once: none of its sectors landed, so no
  result will come. The channel must give every selected sector of such an attempt a
  result once its data output began (interface chapter), as for an abort.

  *Landed.* The engine snoops the decode jobs that the channels hand the codec
  (``dec_job_i``, ``dec_land_i``; one per channel and cycle) into one flop per tag,
  registered once and ORed with the tag's flop in stage 1, so a landing is seen in stage 1
  from the cycle after its handshake. A channel event reaches the engine two cycles after it
  leaves the channel (the scheduler's event path) and stage 1 one cycle later, so every
  decode job of the attempt accepted up to two cycles after its ``TIMEOUT`` left the channel
  is seen. The flop is cleared when the tag's command is snooped and when a retry attempt
  starts (all results of the previous attempt are then back); a landing in the same cycle
  wins. The flop is needed because a sector that landed before the timeout has no result yet
  for hundreds of cycles (decode) and the attempt's ``DATA_DONE`` never comes once the
  channel reset flushed the read.

  *Race order.* ``TIMEOUT`` against ``DATA_DONE``: ``DATA_DONE`` first marks the data out;
  if every result is then back the attempt has ended and the later ``TIMEOUT`` is stale,
  else the ``TIMEOUT`` decides ``TIMEOUT`` and the completion waits for the rest; a
  ``DATA_DONE`` after the ``TIMEOUT`` changes nothing. ``TIMEOUT`` against results: a good
  result taken before the ``TIMEOUT`` is delivered (and must be acknowledged), one taken
  after it is freed; the last result completes the command. ``TIMEOUT`` against an abort of
  the tag: either order, the command owes a release; once the last result is back the
  release is requested behind the last delivery and the completion follows ``RELEASED``;
  the status is ``TIMEOUT``, or ``ABORTED`` when a delivery sent before the abort was not
  acknowledged (the abort may have cut it in the DMA), as for any aborted command.
  ``TIMEOUT`` against an AXI error: the status is ``AXI_ERR`` in either order (an AXI error
  is kept), with its release.

  *DMA counting.* A timed-out read that is not stopped counts its deliveries as any read:
  the completion waits until every delivery sent has its ``DELIVERED``. With an AXI error
  or abort, a delivery still in the engine's delivery FIFO when ``DRAINED`` arrives is
  counted too: it reaches the DMA after ``DRAINED``, is taken as stopped (no write, its slot
  freed, a further ``DRAINED``), and the release behind it is answered only once it has
  retired, so ``RELEASED`` covers it. ``DRAINED`` itself counts nothing for a read.
* AXI error (``IDN_DEV_AXI_ERR``): deliveries stop; for a read, its pending sectors are still
  resolved (their slots are freed) and the attempt's data output awaited; a retry sequence
  gets its done request and its restore; then the release; the command completes
  ``AXI_ERR`` after ``RELEASED``.
* Abort: an aborted read completes ``ABORTED`` once its data output ended and every
  sector of the attempt has its result (decoded, or ``DROPPED``); each result's slot is
  freed by the engine (a delivery sent before the abort frees its own slot in the DMA),
  so every slot of the read is freed exactly once, after nothing can write it (a dropped
  job is queued after the last write of its slot), and no result of the command can reach
  a later command of the tag. An aborted program or erase reports its real status, or the
  status of its ``CUT`` (above). An abort of a tag with no command changes nothing (see
  Abort order).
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
  restore is owed or running; it is presented only once the scheduler's port has taken the
  tag's retry requests (Completion order).

XOR (XOR engine chapter, Integration). A read whose command carries XOR control (byte 15 of
its descriptor in ``feat_addr``, ``xop`` 1 or 2) keeps ``xacc``, its context and ``xdone`` in
its state word. A delivery pushed when no other sector of the attempt is unresolved and none
failed is the accumulate's final sector: it carries ``xlast`` (every other selected sector
was delivered before) and sets ``xdone``. Every accumulate sends one outcome at its
completion, in the completion's pass (``xpoison_o``, registered, on the XOR engine's outcome
port of its own, which takes one every cycle: nothing queues it): ``done`` set; ``cancel``
when it ends without its final word (``xdone`` low: uncorrectable sectors after the retry
policy, an abort, a timeout, an AXI error before the final sector); ``clean`` low (a
poison) when its status is not ``OK``, whatever ended it. The DMA cancels a final sector's
delivery that ends without its last word. The engine keeps a context from clears and
waiters until every outcome of its accumulates has come, so the poison is in the context's
flag before a waiter of the accumulate reads it and never reaches a context cleared after
the accumulate (XOR engine chapter, Poison and outcome).

A program with ``xop`` 1 (an accumulating program) keeps ``xacc`` too; its words are ended by
the DMA (stream 0: its last word, or a poison and an end word after a failed fetch), so
``PROG_READY`` and ``DRAINED`` set its ``xdone``. Its outcome follows the same rule: one
aborted after its fetch and cut, timed out or failing on the array poisons; one that
completes without ``PROG_READY`` or ``DRAINED`` (cut while queued, by an abort: the DMA
never took its fetch) also cancels. ``IDN_DEV_XOR_POISON`` (a parity program whose context
was poisoned) is taken like ``AXI_ERR`` with the status ``XOR_POISONED``: the program
completes once ``DRAINED`` and the scheduler's ``CUT`` have come and its release is answered.

Tested by ``rec_xor`` (both configurations): the mark on the last delivery, also after a
retry; no mark and no outcome without XOR control; one outcome per accumulate: clean without
cancel after ``OK`` (also after a retry), poison with cancel after an uncorrectable end and
after an abort that delivered nothing, poison without cancel after an AXI error on the final
sector and after an abort while the final sector's delivery was not acknowledged, poison
without cancel for an accumulating program aborted after ``PROG_READY`` and cut, poison with
cancel for one cut before its fetch. ``IDN_DEV_XOR_POISON`` is not covered by ``rec_xor``;
tested at the top (``top_xor_poison_*``).

Copyback
--------

The copyback chapter (Recovery engine) specifies the rules; this is how the engine keeps
them. A snooped command of kind ``IDN_NOP_COPYBACK`` opens a state word of its own kind with
the sector mask as pending, the sector mask kept apart (``smask``) and the destination die.

* *Read half.* The read fields and rules apply (attempt matching, retry sequence, done
  request and restore, landed flop, timeout, abort, stale events) to channel events of kind
  read and to the set features of its sequence; ``fin`` is the read half's outcome decided.
  A sector result pushes neither a delivery nor a free, also for a sector not pending: clean
  and corrected sectors add their corrected bits, any other result marks the sector failed,
  and an erased one also marks it erased. At the attempt's end a copyback with failed and no
  erased sectors and a retry allowed (as for a read) sends a retry request with ``smask``
  and restarts on ``smask``, with the failed and erased masks and the corrected-bit total
  and maximum cleared; an erased sector ends it without retry. Otherwise the outcome is
  ``OK`` or ``UNCORR`` (``result``: the failed mask), ``ABORTED`` after an abort or
  ``TIMEOUT`` as for a read.
* *Outcome.* In the pass that decides the read half, ``cb_o`` gets the tag and ``ok`` (the
  outcome is ``OK``) through a four-entry FIFO, once (``cb_sent``). A ``CUT`` of kind read
  (the read entry cut while queued, by an abort before the grant) decides ``ABORTED`` and
  sends no outcome: no chain exists and the scheduler cuts the program entry with it.
* *Program half.* ``PROG_READY`` or ``DRAINED`` is the DMA's answer to the fetch
  (``cb_dma``); the first ``OP_DONE``, ``TIMEOUT`` or ``CUT`` of kind program ends it
  (``pg_end``) with its status: ``OK`` or ``PROG_FAIL`` with the failing planes,
  ``TIMEOUT`` with an error log event naming the destination die, or the status of a
  ``CUT`` (Rules): ``ABORTED`` for an aborted tag whose program never reached the die (no
  program ``DATA_DONE`` and no ``SUSPENDED``), else ``RESET_ABORT``.
* *Completion.* Once the read half is decided, the program half has ended and, when an
  outcome was sent, the DMA has answered, an aborted copyback requests its release; the
  completion then follows the rules of every command (release answered, retry restore
  ended, retry requests taken by the port). Its status is the read half's failure, else the
  program's; ``result`` the failed mask or the failing planes; ``erased_mask`` the erased
  sectors (only a failed read has any); ``tot_cbits``, ``max_cbits`` and ``retries`` of the
  read's last attempt.

Assertions
----------

Input queues never overflow; outputs never pushed without room; valid/ready stability of
deliveries (and releases), frees, completions and retry requests; a release presented only
while no delivery is queued; a delivery only of a running command and only from a sector
result; a done request carries no sectors; the release count never overflows; an abort pass
pushes no retry request or completion, and a queued abort waits only for older commands
(Abort order); no completion presented before the port took its tag's done request without
restore, and no command snooped for a tag whose completion or retry request is still in the
engine (Completion order). Copyback: the outcome pushed at most once per copyback and only
for a copyback (against a per-tag record apart from the state word), never into a full FIFO
and never by an abort pass; no delivery or slot free pushed for a copyback's tag (against a
per-tag record from the snoop to the completion); a copyback completes only after its
outcome or with its read entry cut while queued; the DMA's answer comes only after the
outcome; valid/ready stability of ``cb_o``. The DMA checks that a tag is not accepted again
while a fetch or delivery of it taken as stopped has not been released (DMA chapter).

Verification status
-------------------

Lint (Verilator ``-Wall``) of ``lint/harness/idn_lint_rec.sv`` in both configurations.
The unit bench ``dv/rec/tb_idn_rec`` (class-based: queued sources with random gaps for the
codec's results and the scheduler's and DMA's events, pulses for the snoop and aborts,
monitors with random ready back-pressure, a cycle watchdog, fixed seeds) has eleven directed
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
  ``RELEASED``; an abort of a tag with no command: no release and no completion.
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

* ``rec_tmo_data``: a read times out after two sectors landed (one delivered before the
  ``TIMEOUT``), no ``DATA_DONE``: no completion before the ``DELIVERED`` and the last of the
  three other results (one decoded after the ``TIMEOUT``, freed, two ``DROPPED``);
  completion ``TIMEOUT``, one error log event, no delivery after the ``TIMEOUT``, every slot
  freed once. The same after ``DATA_DONE`` with nothing seen landing and both results in the
  codec. Each tag then serves a new read ``OK``.
* ``rec_tmo_abort``: ``TIMEOUT`` then an abort, with results to come: no release before the
  last result, completion ``TIMEOUT`` after ``RELEASED``. An abort with a delivery not
  acknowledged, then ``TIMEOUT``: completion ``ABORTED`` after the last result and
  ``RELEASED``. ``TIMEOUT`` with an AXI error while a delivery is still in the engine's FIFO
  when ``DRAINED`` arrives: that delivery reaches the DMA, then the release, completion
  ``AXI_ERR`` after ``RELEASED`` and after the last result.
* ``rec_tmo_nodata``: a read times out before any data: completion ``TIMEOUT`` at once, no
  slot freed. A retry attempt times out in its busy phase after the first read's sectors
  landed: the first attempt's landings do not count, completion ``TIMEOUT`` (one retry, no
  done request) once the first read's delivery is acknowledged.

* ``rec_tag_reuse``: the next command of a tag in the first possible cycle. Three times on
  one tag: a read fails, is retried, the retry feature address is disabled before the
  attempt's set features, the re-read fails, and the scheduler model does not take the done
  request (no ``restore``) for 40 cycles: no completion of the tag may be presented then, nor
  before the port takes the request; the next read of the tag (another die) is snooped in the
  cycle after the completion's handshake; each completes ``UNCORR`` with its failed mask and
  one retry, a last one ``OK``. Then an abort of an idle tag in the cycle of a command of
  another tag, with a read of the idle tag snooped in the next cycle: the read is not aborted
  (two deliveries, no release, ``OK``); a read snooped in the cycle of an abort of its tag is
  aborted (no delivery, its slot freed, release, ``ABORTED`` after ``RELEASED``).

* ``rec_abort_cut``: aborted programs, erases and copybacks cut by a channel reset
  (Rules, ``CUT``). A program aborted after its ``DATA_DONE`` and then cut: ``RESET_ABORT``;
  aborted after its ``DATA_DONE`` and then polled (``OP_DONE``): ``OK``; aborted after
  ``PROG_READY`` and cut without a ``DATA_DONE`` (flushed before its data input):
  ``ABORTED``. An erase aborted while suspended (``SUSPENDED`` naming its tag) and then cut:
  ``RESET_ABORT``; an erase aborted while queued and cut: ``ABORTED``. A copyback whose read
  half ended ``ok``, aborted after ``PROG_READY`` and its program's ``DATA_DONE`` and then
  cut: ``RESET_ABORT``; one aborted during the re-encode (``DRAINED``, ``CUT``):
  ``ABORTED``. Each completes once, after its release's ``RELEASED``, with no delivery and
  no slot freed by the engine.
* ``rec_abort_erase``: erases and their confirm's ``DATA_DONE`` (kind erase). Aborted after
  its ``DATA_DONE`` and then cut: ``RESET_ABORT``; aborted after its ``DATA_DONE`` and then
  polled (``OP_DONE``): ``OK``; aborted and cut with no ``DATA_DONE`` (flushed before its
  start job): ``ABORTED``; not aborted, ``DATA_DONE`` then ``OP_DONE``: no completion
  between them, ``OK``. Each stopped erase completes once, after its release's
  ``RELEASED``.

All twenty-two pass (``dv/tests.txt``, ``bash dv/scripts/run_tests.sh`` on the ``rec_*`` lines). Copies
of the engine with a planted bug (deliberate test bugs, not in the product) were run on
``rec_tag_reuse`` in both configurations: one that presents a completion without waiting for
the port fails (``a_cpl_after_done_taken`` fires at the held done request), one that takes
the command snoop before an older abort fails (the read snooped after the abort of its idle
tag is aborted: no delivery). The top-level test ``top_tag_reuse_boot`` (testplan) reposts tags in the
first cycle their completion is visible, after done requests without restore and after
aborts of an idle and of a queued tag; it passes, and so do the other 47 boot top-level tests
of ``dv/tests.txt`` on this version; ``top_tag_reuse_dc`` passes with ``top_retry_many_dc``,
``top_abort_mid_dc``, ``top_random_f1_dc`` and ``top_regs_dc`` in one datacenter run. In
each of its three retry rounds (both configurations) the done request had no restore and
the reposted read was submitted in the core cycle its tag's completion was reaped.
A copy of the engine with the earlier rule (a timed-out read completes at once) fails
``rec_tmo_data`` and ``rec_tmo_abort``. With the timeout rule, the landing snoop and its
assertions (a timed-out read completes with no result pending and delivers nothing after
its ``TIMEOUT``; a sector lands only for a tag with a command), the boot top-level tests
``top_timeout_boot``, ``top_timeout_susp_boot``, ``top_abort_boot``, ``top_abort_mid_boot``,
``top_random_f1_boot`` to ``top_random_f4_boot`` and ``top_retry_slverr_boot`` pass, and so do
the datacenter ``top_abort_dc``, ``top_random_s1_dc`` and ``top_axi_wr_slverr_dc``. No
top-level test times out a read after its data output began (today's channel cannot), so
that case is covered by the unit bench only.

Copyback (this version): the bench connects ``cb_o`` with its ready held high, as the
scheduler's port is; ``rec_cb_{dc,boot}`` (below) send copybacks. With the copyback logic in
the engine, the 24 ``tb_idn_rec`` lines of ``dv/tests.txt`` pass, and so do the boot top-level
tests ``top_smoke_boot``, ``top_abort_boot``, ``top_abort_mid_boot``, ``top_retry_boot``,
``top_retry_tab_boot``, ``top_retry_slverr_boot``, ``top_retry_many_boot``,
``top_retry_faddr_boot`` and ``top_reset_traffic_boot`` and the datacenter ``top_smoke_dc``,
``top_abort_dc`` and ``top_reset_traffic_dc`` in one run, none of which posts a copyback (on
the engine as first merged; the top-level copyback tests run on the whole copyback version). Lint (Verilator ``-Wall``, slang) of the
engine's harness in both configurations and of both shipped tops is clean. ``make synth
RUNS=dc_rec``: 20,137 cells, 10 macros, 5,386 square micrometers, worst setup slack +718.0 ps
(``sec_res_valid_i`` to ``sec_res_ready_o``); the state word's copyback fields (sector mask,
destination die, program half) widen the state RAM by two macros. That run predates the
on-the-die flag, which widens the state word from 274 to 275 bits (still five 64-bit macro
columns); ``make synth RUNS=dc_rec`` was not run again with it.

With the on-the-die flag, the 28 ``rec_*`` lines of ``dv/tests.txt`` (``rec_abort_cut``
included) pass, and so do the 21 boot top-level tests of ``dv/tests.txt`` whose names
contain ``abort``, ``reset`` or ``timeout``, in one ``bash dv/scripts/run_tests.sh`` run;
the datacenter top-level tests were not run with it. ``rec_abort_cut`` fails on the engine
without the flag (the program, the suspended erase and the copyback cut after their
confirm complete ``ABORTED``).

With an erase's ``DATA_DONE`` at its confirm (sequencer chapter, Events), the 30 ``rec_*``
lines of ``dv/tests.txt`` (``rec_abort_erase`` included) pass in one
``bash dv/scripts/run_tests.sh`` run; ``rec_abort_erase`` fails on the engine that takes a
``DATA_DONE`` as on the die only for a program (the erase aborted after its ``DATA_DONE``
and cut completes ``ABORTED``). At the top, the erase phase of ``top_abort_cut_boot`` (an
erase aborted after its D0h reached the die and cut by another die's timeout reset) completes
``RESET_ABORT``, and ``ABORTED`` on the RTL before the erase's ``DATA_DONE``; the 27 boot
top-level tests of ``dv/tests.txt`` whose names contain ``abort``, ``reset``, ``timeout``,
``erase`` or ``susp`` pass. The datacenter top-level tests were not run with it.

Known limits:

* The scheduler's chain release of a timed-out read frees the read's whole chain; it is
  right only while the read's data never came out, which holds for today's channel (it times
  out a read only in its busy phase or in the wait for R/B# inside its start job; the
  scheduler asserts at the channel boundary that a read's
  ``DATA_DONE`` never follows its own ``TIMEOUT`` and its ``TIMEOUT`` never follows its own
  ``DATA_DONE``). The engine does not rely on it: it frees each result's slot and waits for
  the results of a read whose data output began, so if the channel ever times out a read
  during its data output, the scheduler must not release that read's chain.

``rec_cb`` (copyback, both configurations; test plan, Copyback: front-end, recovery-engine and
DMA benches): one flow per copyback against a model of the copyback chapter's Recovery engine
section, every row of its Error cases table and the ``OK`` paths directed, then 48 random
flows, four at once on four dies, one in five a plain read, and a reset with copybacks in
flight. It passes in both configurations (``rec_cb_dc``: 62 flows, 10 with retries;
``rec_cb_boot``: 59, 7). The test reads ``erased_mask`` as the erased sectors of the read's
last attempt whenever the read failed (uncorrectable, erased, timeout or abort), as the
Copyback section above states; the copyback chapter's Error cases table names it only for the
erased row.
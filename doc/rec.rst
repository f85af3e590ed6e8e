Recovery engine
===============

``idn_rec`` owns command outcomes: it decides delivery, retry and completion for every tag.

State and pipeline
------------------

The per-tag state is one word of an ``idn_ram_tp`` (``NUM_TAGS`` words): valid, kind, raw, t,
die, pending / failed / erased sector masks of the current attempt, deliveries sent and
acknowledged, corrected bits total (saturating) and maximum, retries used, retry policy, and
the flags data-out, in-retry, restore running, AXI error, drained, CUT seen, aborted, outcome
decided, with status and result. Masks use the descriptor's bit ``16p + i``; a sector result
names the dense index ``p * SPP + i`` and is mapped to its bit (a constant offset for plane 1).
Two stages: stage 0 chooses one input (command snoop, abort, scheduler event, DMA event, sector
result, in that priority) and reads the tag's word; stage 1 updates it, writes it back and
pushes outputs. The RAM does not return a word written in the cycle it is
read, so stage 1 takes the word written in the previous cycle when the tags match (one level
of forwarding suffices: older writes are in the RAM). A merged event (two tags) takes two
passes. Suspend, resume and reset-done events need no state and are consumed directly.
Non-command inputs stall while any output FIFO (four entries) could not take two more
entries; the command snoop never stalls (it pushes nothing), so its four-entry queue cannot
overflow.

Rules
-----

* Sector result: clean, corrected, erased -> ``idn_deliver_t`` (erased: all ones, flagged);
  uncorrectable -> slot freed, sector marked failed. A result for a sector not pending
  (command gone or a repeat), or of a command stopped by an abort or AXI error or whose
  outcome is already decided (a timeout), frees its slot.
* Channel events act on a command only when their ``kind`` is the command's, except the
  ``SET_FEAT`` of a read's retry sequence: its ``TIMEOUT`` ends the command, and the
  ``OP_DONE`` or ``TIMEOUT`` of the restore ends the wait for it. Any other event carrying the
  tag is stale and changes nothing.
* Read attempt done when no sector is pending and the data is out (``DATA_DONE`` or
  ``OP_DONE`` of a read). Failed sectors with retry enabled, attempts left and the retry
  feature address enabled: retry request with the failed mask and entry ``first + attempt``;
  the attempt state restarts on those sectors. Otherwise the outcome is decided: ``OK`` or
  ``UNCORR`` with the failed mask, and, after any retry, a done request restores the default
  read level.
* Program or erase ``OP_DONE``: ``PROG_FAIL`` / ``ERASE_FAIL`` with the failing planes of the
  tag (``tag[p]`` owns plane ``p`` of a merged operation), else ``OK``. Read ID, read status and
  get features: the event's result bytes. ``TIMEOUT``: ``TIMEOUT`` and an error log event
  (die timeout, tag, die). ``CUT``: ``ABORTED`` if the tag was aborted, else ``RESET_ABORT``;
  a program whose fetch failed on an AXI error keeps ``AXI_ERR`` and completes once both the
  scheduler's ``CUT`` and the DMA's ``DRAINED`` have arrived, in either order.
* AXI error: deliveries stop; the command completes ``AXI_ERR`` after ``DRAINED`` and, for a
  read, after its pending sectors resolved (their slots are freed); a retry sequence gets its
  done request.
* Abort: an aborted read completes ``ABORTED`` once its data output ended; an aborted program
  reports its real status.
* A completion is pushed only when every delivery sent has been acknowledged (``DELIVERED``),
  or, for a command stopped by an abort or an AXI error, once ``DRAINED`` arrived (a stopped
  delivery reports no ``DELIVERED``; an AXI error always waits for ``DRAINED``), and no retry
  restore is owed or running: after the done request, the completion waits for the restore's
  ``SET_FEAT`` to end (when the retry feature address is enabled at that time), so the tag is
  not reused while an operation of it is still on a die.

Assertions
----------

Input queues never overflow; outputs never pushed without room; valid/ready stability of
deliveries, completions and retry requests.

Verification status
-------------------

Lint (Verilator ``-Wall``, slang) and Yosys elaboration in both configurations; there is no
unit test, the behaviour is left to the top-level tests. Known limits:

* An aborted read whose codec jobs are dropped completes without waiting for them; a late
  result of it is freed as unexpected, but could be taken for a new command of the same tag
  if the tag is reused at once.
* A delivery still queued in the engine's output FIFO when the DMA reports ``DRAINED`` for a
  stopped command can reach the DMA after the completion.
* Disabling the retry feature address between a retry request and its done request leaves
  the completion waiting for a restore that the scheduler does not issue.
* The ``OP_DONE`` of a read may arrive after the attempt ended and a retry request was sent;
  it then marks the next attempt's data out early (the attempt still waits for its sectors).

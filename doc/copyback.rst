Copyback
========

A copyback reads a page, corrects it and programs the selected sectors into another page,
re-encoded with the destination's ``t``, address tag and scrambler seed, without moving
host data: the flash translation layer's garbage collection and wear levelling move valid
pages this way without a round trip through host memory, and without the NAND's internal
copyback, which would carry bit errors over uncorrected. This chapter specifies the
operation end to end, unit by unit, before its RTL. The descriptor layout (opcode 12, the
destination ``idn_cb_dst_t`` in bytes 16..23, the invalid rules) is in the interface
chapter; Built in this version, at the end, says which parts this version of the RTL builds.

Operation
---------

The source is ``die``, ``plane_mask``, ``block``, ``page``, ``sect_mask``, ``t`` and the
retry policy of the descriptor header; the destination is die, block, page and ``t`` of
``idn_cb_dst_t``, with the source's plane mask and sector mask. Sector ``i`` of plane ``p``
of the source goes to sector ``i`` of plane ``p`` of the destination. Source and
destination are any two dies: the same die (another block, or another page of the same
block), another die of the same channel, or a die of another channel.

End to end:

1. The front end validates the descriptor, takes one credit of the source die's queue and
   one of the destination die's in one cycle (two of one die when they are the same) and
   sends one command (kind ``COPYBACK``) to the scheduler.
2. The scheduler enters it twice under its tag: a read entry on the source die (block CAM on
   the source block) and a program entry on the destination die (block CAM on the
   destination block) that waits for its data, as a program waits for its fetch.
3. The copyback reserves the page's slots in the program class, in command order with the
   other programs, against the program quota: its slots end as program data. The read
   entry runs as a read on that chain.
4. The channel lands the source sectors, the codec decodes and corrects them in their slots
   as for any read, and the recovery engine collects the results, with read retry per the
   policy (a copyback's attempt re-reads the whole selection onto the same chain).
5. When every selected sector of one attempt is clean or corrected, the recovery engine
   tells the scheduler (``cb_o``, ``ok``); the scheduler sends the program entry's fetch to
   the DMA marked re-encode: the DMA reads no host memory and queues one encode job per
   sector with the destination ``t`` and address tag, which rewrite the metadata, CRC and
   parity of each slot in place; after the last encode done the DMA raises the program's
   data-ready (``prog_ready``) as after a fetch.
6. The program runs as any program on the destination die; the channel scrambles with the
   destination's seed and frees each slot as its data leaves the buffer.
7. The completion reports the program's status, or the read's failure with its failed
   sector mask. On a failure of the read (uncorrectable, erased, timeout, abort) the
   recovery engine tells the scheduler (``cb_o``, not ``ok``), whose discard fetch makes the
   DMA free the chain; no program is issued.

No AXI data moves. The completion goes to the ring's completion ring like any other.

Front end
---------

*Validation* (dispatch stage 1, the interface chapter's rules for opcode 12): the tag, the
source die, the reserved bits of the header (flags [3:1], plane mask [7:2], retry control
[6:4], first retry entry [7:4]); a plane mask that is not zero and names only existing
planes; the source ``t`` in ``T_MIN..T_MAX``; a sector mask that is not zero and lies inside
the selected planes and ``SPP``; the source page inside ``ADDR_FMT.PB`` page bits; byte 15
zero (a copyback carries no XOR control); the destination die below the die count, the
destination ``t`` in ``T_MIN..T_MAX``, the destination page inside the page bits, bytes 17
and 23 zero, and bytes 24..63 zero (they are reserved: a copyback has no scatter list).
There is no scatter-list length check (stage 2 passes). An invalid copyback completes
``INVALID`` at once and reaches no die, as any invalid descriptor. Source and destination
are compared for one case only: a copyback onto its own source page (destination die,
block and page equal to the source's die, block and page) is invalid. Entered, its program
entry would wait in the block CAM behind its own read entry (same die, same block) while the
read's data waits for that program; refusing it at the check costs one registered compare.
Any other destination page that is already programmed is the firmware's error, as for a
program.

*Credits on two die queues.* A copyback is dispatched only in a cycle in which it can take
both credits: one of the source die and one of the destination die, or two of the die when
both are one die. Both are taken in the action cycle; it never holds one credit while it
waits for the other, so credits cannot deadlock between copybacks that wait for each
other's dies. A copyback that finds a credit missing waits like any descriptor whose die
queue is full (action 5 of the front-end chapter: its ring waits, the other rings go on).

Without more, a copyback could wait indefinitely while the other rings keep taking, one at
a time, the credits of one of its two dies. So the dispatch unit has one *credit hold*
register (ring, source die, destination die): when a copyback's action finds a credit
missing and the register is empty, it records the copyback. While the hold is recorded, a
descriptor of another ring that needs a credit of a held die (and a parity program leaving
its aside slot) is dispatched only if the die keeps, after its take, the credits the holder
needs; otherwise it waits as for a missing credit (head-of-line for its ring only; commands
to other dies go on). The hold clears when the copyback is dispatched (or consumed as a busy
tag), when its ring is disabled, or at reset. The hold cannot
deadlock: there is one holder at a time, so there is no cycle of holders, and
die queues drain without the front end (every queued entry is issued or cut: die
scheduler chapter, Liveness), so the held dies reach the credits the copyback needs within
the scheduler's liveness bound and the copyback goes at its ring's next turn of the
weighted round robin (the front-end chapter gives the bound in cycles). A second copyback
that finds a credit missing while the hold is taken waits like a plain descriptor, and its
ring is woken also when the hold clears, so that it can record the hold.

A ring that posts copybacks back to back would record the hold again as soon as it clears,
and the other rings' commands to those dies would get only the credits the holder leaves.
So a ring records the hold at most its weight's number of times in a row; the release that
ends its turn starts a bar (front-end chapter, Bar after a release): the ring records no
hold until every other ring that was waiting for a held die has had its turn of dispatches
(each up to its weight, in the weighted round robin's order, the other commands to those
dies held off meanwhile), or until other commands have taken as many credits of those dies
as the other rings' weights sum to. The front-end chapter states the shares this gives and
the bound ``B`` within which the barred ring's next copyback is dispatched.

The copyback takes at most two credits of one die (``DIE_Q_DEPTH`` is 8). Its credits come
back one per entry: the read entry's when the read is issued to the channel or cut, the
program entry's when the program is issued or cut (scheduler, below).

*Command.* ``idn_cmd_t`` with ``kind = IDN_NOP_COPYBACK``: die, plane mask, block, page,
sector mask, ``t`` and retry policy of the source, and the destination in new fields
``dst_die``, ``dst_block``, ``dst_page``, ``dst_t`` (Interface changes, below). The front
end presents no command in the cycle after a copyback (its dispatch takes at least
``BPD + 4`` cycles per descriptor; asserted), so the scheduler may load the program entry
into its die's insert register in that cycle.

*Regulators.* A copyback moves no host data: it is charged ``NODATA_CHARGE`` to the ring's
program bucket (it takes a die's program time, as an erase does).

*Tag table.* The tag is busy from dispatch to the completion's write response, as for any
command. The meta word records completion class *program*: a copyback counts in
``CMD_COUNT`` programs (register chapter). The scatter-list word is written as usual (it
holds the destination bytes) and is never read: the DMA looks up no scatter list for a
copyback.

Die scheduler
-------------

Two entries of one tag
~~~~~~~~~~~~~~~~~~~~~~

The command is entered as two entries: the *read entry* on the source die (kind read, the
``cb`` flag, source block, page, plane mask, sector mask and ``t``), loaded into the source
die's insert register in the acceptance cycle and inserted in the next, and the *program
entry* on the destination die (kind program, the ``cb`` flag, destination block and page,
the source's plane and sector masks, destination ``t``), loaded in the next cycle and
inserted one cycle after the read entry (scheduler chapter, Structure: insert register). Each takes a queue entry of its die and its die's credit. Every other entry treats
them as a read and a program of that die, except where this section says otherwise.

Entry states of the two entries:

==============  ===========================================================================
Entry           States
==============  ===========================================================================
read entry      ``QUEUED`` -> (copyback granted) ``READY`` -> ``PRES`` ->
                ``ISSUED`` -> free on ``OP_DONE`` or ``TIMEOUT``; re-issued on its chain
                after a channel reset that cut it before its ``DATA_DONE``; ``CUT`` when
                the copyback is aborted before its grant
program entry   ``QUEUED`` -> (copyback granted) ``CB_WAIT`` -> (outcome from the recovery
                engine) ``FETCH`` -> ``READY`` on ``prog_ready`` -> ``PRES`` -> ``ISSUED`` ->
                free on ``OP_DONE`` or ``TIMEOUT``; ``FETCH`` -> ``CUT`` on ``prog_ready``
                with ``prog_ready_err`` (discard, or the re-encode was aborted);
                ``CUT`` with the read entry when aborted before the grant; ``CUT`` at
                ``RESET_DONE`` when a channel reset interrupted it after its issue
==============  ===========================================================================

``CB_WAIT`` is new: the program entry's chain is reserved (by the copyback's grant) and is
being filled by its read; it is not ready, offers nothing and is never a candidate.

Block CAM
~~~~~~~~~

Each entry is compared with the entries of its own die at its insert, as any entry: the
read entry depends on every older entry of the source die to the source block with an
overlapping plane mask, the program entry on every older entry of the destination die to
the destination block, and both on the die-wide operations of their die. The program entry
never depends on its own read entry (same tag; the compare excludes it): when source and
destination are one die and one block, the program already waits for the read's data, which
comes only after the read's data output, and a CAM dependency on its own read would make the
copyback's reservation wait for itself (Reservation, below). Later entries depend on the
two entries as on a read and a program:

* a read of the destination block posted after the copyback waits for the copyback
  program's ``OP_DONE`` and returns the new data;
* a program or erase of the source block posted after the copyback waits for the read
  entry's ``OP_DONE`` (the ordering kept for reads; see Known limits for retries);
* a program of the source page or an erase of the destination block posted before the
  copyback runs first.

Reservation
~~~~~~~~~~~

The copyback reserves one chain of ``popcount(sect_mask)`` slots, plane 0's sectors first,
as a program: ``idn_res_req_t.prog = 1``, counted against the program quota, in command
order with the programs of both its dies (a program of either die posted before it is
granted before it, one posted after it after it, except while the copyback cannot be
granted, below); across the dies that share no command the
program choice decides (die scheduler chapter, Reservations). Correction: an earlier form of
this section reserved copybacks from a program order FIFO of all dies; the scheduler had
already replaced that FIFO by the per-die program choice (each die offers its oldest queued
program). So the destination die offers the copyback as its program, the program entry
names its read entry (source die and entry index) instead of a FIFO entry naming both dies,
and the read entry holds the copyback's place in the source die's program order: the
copyback is granted only while its read entry is that order's oldest member (on one die the
program entry holds the place). A copyback that heads a die's order and cannot be granted
does not hold that die's other programs: while the oldest member is a copyback read entry,
or a copyback program entry whose read entry may not be reserved yet, the die offers its
oldest program that is no copyback, if that program reaches (reach matrix) no member of the
order; a program of the copyback's block, or one behind a die-wide operation, waits (die
scheduler chapter, Reservations). So a program of either die posted after the copyback is
granted before it only while the copyback cannot be granted, other copybacks and same-block
order stay in command order, and the copyback keeps its place. Its head may reserve when its
program entry reaches (reach matrix) no read without slots and its read entry is eligible
(no older entry of its die that it depends on is left; a head whose copyback was aborted is
cut at its turn instead); the head's flags are read from both dies. Correction: the read
entry must be eligible, not only reach no read without slots, for two reasons: a read
holding its slots is dispatched without a dependency check (every read the read class
reserves is eligible), and a read entry depending on a queued program of its source die
(same block) would otherwise hold quota from its grant while that program waits for quota
(Liveness). Reads do not reserve for it: the
read entry is skipped by the read class (a die's oldest eligible read, the read head and
the channel share never offer it, and it does not count among the die's reads reserved
ahead), and a die that waits for "the oldest eligible read being reserved" (dispatch rule 5)
never waits for a copyback read.

The grant's response acts on both entries in one cycle: the done pulse names the source
die as for a read (the read entry takes the head slot and goes to ``READY``: it has no
``RESV`` of its own, the copyback's outstanding request being its program entry's) and the
destination die by a second compare (the program entry takes the head slot and goes to
``CB_WAIT``). The head slot is also written into a tag-indexed RAM (``NUM_TAGS`` words of
``IDN_SLOT_W`` bits, written at the grant), read by the retry sequence (below).

Channel share: the copyback's grant is not gated by the share (it is program class), but
its sectors count in its source channel's count from its read's issue to the channel until
its data output ends, so that the landings of the channel (``land_i``) stay matched to the
count. Counting it from the grant, as a read is counted, would let a copyback reserved long
before its die is free take its channel's share from the host reads meanwhile.

Read, retries and data-ready
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read entry is dispatched as a read (reads first on its die), with the copyback's chain.
A copyback read may be a cache read leader or follower like any read that holds its slots.

*Retry sequence.* A retry request of a copyback tag (known from the command store) names the
copyback's whole sector mask. The die's sequence runs as for a read (exclusive die, set
features with the entry, done request with or without restore) except that it reserves
nothing: the re-read runs with ``retry = 1`` on the copyback's own chain (head slot from the
tag RAM above), every selected sector again. A partial re-read would land on a second chain,
and the program needs one chain in sector order; relinking slots into the chain would need
a link-write port in the buffer manager and a per-tag slot list. A re-read needing no
reservation also keeps the copyback from waiting for quota while it holds quota (Liveness).

*Data-ready.* ``cb_i`` (``idn_cb_done_t``: tag, ``ok``; valid/ready, ready constant high as
for the retry port) comes from the recovery engine once the read's outcome is known. Every
die compares the tag with its entries (the per-entry tag compare that aborts use); the
program entry in ``CB_WAIT`` goes to ``FETCH`` with a pending fetch flag. A pending
copyback fetch is sent through the fetch port (``idn_prog_fetch_t`` with ``reenc = 1``,
and ``discard = !ok``; die, block, page and ``t`` of the destination, the tag's head slot,
the sector mask) by the fetch sender, which alternates between its queue of granted programs
and the pending copyback fetches when both wait. The pending copyback fetches leave each
die oldest first, the dies round-robin (correction: not oldest first across the dies, which
would need an age order across the dies' entries; each die offers its oldest from an offer
register, so the choice across the dies starts from registers). The outcome is registered
at the port and acts on the entries one cycle later. The DMA answers with
``prog_ready``: without ``err`` the entry is ``READY`` (data encoded); with ``err`` it is
``CUT`` (discarded, or the re-encode was aborted: the DMA has freed the chain). The ``CUT``
event goes to the recovery engine and the die credit is returned when it is taken, as for
a program whose fetch failed.

Merges
~~~~~~

Copyback entries never merge, with each other or with other reads and programs (their
merge matrix bits are zero):

* a merged read shares one chain between two tags; a copyback's chain must hold exactly its
  own sectors in sector order, since the same chain becomes its program's data and is freed
  as program slots;
* a merged program waits up to 255 cycles for its partner's data; a copyback program's data
  comes from a read and a decode, whose time has nothing to do with a fetch;
* a copyback already names both planes in its plane mask: a two-plane copyback is one
  two-plane read and one two-plane program of one tag, each with one chain (plane 0's
  sectors, then plane 1's), as a two-plane read and a two-plane program of one command are
  today. Two single-plane copybacks of one page on two planes run as two single-plane
  operations.

Cache program, cache read, suspend
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Once ``READY`` the copyback program is a program of its die: it may carry ``cache`` and be
  a cache program follower; it may be suspended by a read under the suspend rules.
* A copyback read is not a read for the suspend rules: it does not make a busy die suspend
  its program or erase, it does not run while the die's program or erase is suspended, and
  a copyback read holding slots does not keep a suspended die from its ``RESUME`` (the
  suspend window serves host reads; a copyback is background work). Correction: nor does it
  run while a retry sequence holds its die, and the sequence does not wait for it: a
  copyback is granted in the program class, so its read may hold slots when a sequence
  starts or be granted during one, and run at the sequence's read level otherwise. It
  waits for the die like a program does, which is bounded (the operation's own time, its
  timeout).
* A copyback program entry in ``CB_WAIT`` holds nothing of its die: it is not ready, so it is
  no candidate, is no partner a ready program waits for, and gives no read or program
  ``cache``.

Channel reset and timeouts
~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules of the scheduler chapter apply to each entry, with one exception: no chain
release (``res_rel_o``) is ever sent for a copyback's chain. A copyback read (or re-read)
whose own ``TIMEOUT`` comes before its ``DATA_DONE`` landed nothing, but its chain also
belongs to its program entry and its slots are counted against the program quota; it is
freed by the discard fetch that follows the recovery engine's outcome (``TIMEOUT``). Per
phase, for a reset of the source channel, of the destination channel, or of their one
channel:

=============================  =============================  =============================
Phase of the copyback          source channel reset           destination channel reset
=============================  =============================  =============================
read queued or reserved        nothing issued (a read being   nothing
                               built is dropped and offered
                               again)
read issued, no ``DATA_DONE``  read ready again, re-issued    nothing
                               on its chain
read ``DATA_DONE`` seen        read complete (its sectors     nothing
                               landed or get results)
retry sequence running         level set again, re-read       nothing
                               re-issued on its chain
read's own ``TIMEOUT``         outcome ``TIMEOUT`` (recovery  nothing
                               engine), discard fetch
``CB_WAIT``, ``FETCH``,        nothing                        nothing (not issued; an
``READY``                                                     operation being built is
                                                              dropped and offered again)
program issued                 nothing                        ``CUT`` at ``RESET_DONE``:
                                                              ``RESET_ABORT``; slots freed
                                                              by the channel
program's own ``TIMEOUT``      nothing                        ``TIMEOUT``; channel reset
=============================  =============================  =============================

A program issued to the destination channel and cut by its reset has its slots freed by
that channel: by its data input, which always runs to its confirm, or by the free-only walk
of a program flushed before its data input (sequencer chapter, Program slot frees). When
source and destination share a channel both columns apply.

Abort
~~~~~

=================================  ===========================================================
Phase at the abort                 Action and completion
=================================  ===========================================================
read queued (before the grant)     both entries cut at the copyback's turn in program order
                                   (two ``CUT`` events, both credits returned), no slot held;
                                   ``ABORTED``
read reserved or running           the read runs on (channel, codec and DMA see the abort: the
                                   channel cuts the data output, sectors not landed get
                                   ``DROPPED`` results); outcome not ``ok``; discard fetch
                                   (the DMA's stop state also starts it in error); ``CUT`` of
                                   the program; ``ABORTED``
between read and program           outcome sent ``ok``: the DMA marks the re-encode in error
(re-encode in the DMA)             (a fetch still pending in the scheduler starts in error by
                                   the DMA's stop state), counts back the encode jobs queued,
                                   frees the chain and answers ``prog_ready_err`` and
                                   ``DRAINED``; ``CUT``; ``ABORTED``
program queued (``READY``)         runs on like any aborted program holding slots (its slots
                                   are freed only by its data input); the program's real
                                   status
program running, past its confirm  finishes; the program's real status
=================================  ===========================================================

An abort in the cycle in which the copyback's reservation is taken runs on as after the
grant (scheduler chapter, Abort: a take of the abort cycle acts on the entry).

Recovery engine
---------------

State
~~~~~

A copyback is a kind of its own in the tag's state word (snooped ``cmd_i`` kind
``COPYBACK``). Its state has two halves. The *read half* uses the read fields (pending,
failed and erased masks of the current attempt, data out, attempt number, landed flop,
corrected bits) and ends with the *outcome*: ``ok`` or a failure status with its masks. The
*program half* holds: outcome sent (``cb_o`` pushed), DMA answer seen (``PROG_READY`` or
``DRAINED``), program ended (``OP_DONE``, ``TIMEOUT`` or ``CUT`` of kind program) with its
status and failing planes. Channel events of kind read act on the read half (matched by
attempt, as for a read); events of kind program on the program half.

Sector results
~~~~~~~~~~~~~~

A copyback's sector result pushes neither a delivery nor a free: every slot of a copyback
stays in its chain, whatever the result, until the chain is programmed (freed by the
destination channel) or discarded (freed by the DMA). Clean and corrected sectors are
marked good and their corrected bits are added to the attempt's total and maximum; an
uncorrectable sector (any ``UNC_*``) or a ``DROPPED`` one is marked failed; an ``ERASED``
sector is marked erased and failed. A result for a sector not pending frees nothing (it is
a slot of the chain, never a stray one).

Attempt end and outcome
~~~~~~~~~~~~~~~~~~~~~~~

When no sector of the attempt is pending and its data is out (as for a read):

* every sector good and the command not stopped: outcome ``ok``;
* some sector uncorrectable, none erased, retry enabled, attempts left, retry feature address
  enabled, not stopped: a retry request with the copyback's whole sector mask and the next
  entry; the attempt restarts on every selected sector, with the failed and erased masks
  and the corrected-bit total and maximum cleared (they describe the attempt whose data is
  programmed);
* otherwise a failure: ``UNCORR`` with ``result`` the failed sectors (uncorrectable or
  erased) and ``erased_mask`` the erased ones; ``ABORTED`` when stopped by an abort;
  ``TIMEOUT`` decided at the read's ``TIMEOUT`` as for a read, and pushed once every result
  of the attempt is back.

An erased source sector is a failure without retry: an erased sector reads the same at
every level, and copying it would write a sector of all ones with a valid code where the
source holds none.

After any retry the done request restores the default level, as for a read, whatever the
outcome. The outcome is pushed once to ``cb_o`` (``ok`` or not) through a four-entry FIFO
like the retry requests (inputs other than the snoop and the aborts also wait while it
could not take two more entries; the scheduler's ready is constant, so it drains), except
when the read entry was cut while queued (no chain exists; the scheduler cuts the program
entry with it).

Completion
~~~~~~~~~~

A copyback completes when its outcome is decided, its program half has ended, the DMA's
answer to its fetch has come once its outcome was sent (every outcome sent finds the program
entry in ``CB_WAIT`` and makes a fetch: ``PROG_READY`` before an ``OP_DONE``; ``DRAINED``
with a ``CUT`` after a discard or an aborted re-encode), the retry restore (if owed) has
ended, and, for a stopped command, its release has been answered, as for any command. The
release of an aborted copyback is requested only once its program half has ended and the
DMA's answer has come, so ``RELEASED`` is its last event. Status, in this order:

* the read's failure (``UNCORR``, ``TIMEOUT``, ``ABORTED``): the program was never issued;
* ``ABORTED`` when the program half ended with a ``CUT`` of an aborted tag whose program
  never reached the die (no program ``DATA_DONE``, its last confirm, and no ``SUSPENDED``);
* ``RESET_ABORT`` for a ``CUT`` by a channel reset; ``TIMEOUT`` for the program's own
  timeout (error log event with the destination die);
* ``PROG_FAIL`` with ``result`` the failing planes of the destination (no retry: the source
  page still holds the data, and firmware posts the copyback again to another page);
* else ``OK``.

Fields: ``retries`` the read attempts used; ``result`` the failed sector mask (``UNCORR``)
or the plane mask (``PROG_FAIL``), zero otherwise; ``erased_mask`` the erased source sectors
of a failed read, zero otherwise; ``tot_cbits`` and ``max_cbits`` of the source read's last
attempt (the data programmed, or the attempt that failed).

Error cases
~~~~~~~~~~~

=====================================  ============================  ===========  ===============
Case                                   Action                        Status       ``result``
=====================================  ============================  ===========  ===============
sector uncorrectable after retries     discard; no program           UNCORR       failed sectors
erased source sector                   discard; no retry, no         UNCORR       failed sectors
                                       program                                    (erased ones
                                                                                  also in
                                                                                  ``erased_mask``)
source read timeout                    channel reset; discard        TIMEOUT      0
abort before the read's outcome        read cut or run out; discard  ABORTED      0
abort during the re-encode             DMA frees the chain           ABORTED      0
abort with the program ready or        program runs                  real status  as the program
running
destination status failure             none                          PROG_FAIL    failing planes
destination program timeout            channel reset                 TIMEOUT      0
destination channel reset after issue  program cut                   RESET_ABORT  0
=====================================  ============================  ===========  ===============

In every case every slot of the copyback is freed exactly once: by the destination channel
as the program's data leaves the buffer, or by the DMA's chain free of a discarded or
aborted fetch, never by the recovery engine or by a chain release.

Codec
-----

The source read is decoded and corrected as any read: decode jobs with the source ``t`` and
the source's expected address tag; corrections are written into the slot before the result
leaves (no word is written after the result; codec chapter). The encode jobs of a copyback
come from the DMA as for a program, with the destination ``t`` and address tag
(``idn_make_atag(dst die, dst block, dst page, sector)``), on slots whose data words hold
the corrected sector. The lane treats them as any encode job:

1. it reads the data words only, ``0 .. S/WB - 1`` (``WB`` the word bytes), never the
   slot's old metadata or parity;
2. it computes the CRC-32 over the data and the job's address tag, and the parity of
   ``t_dst`` over data, tag and CRC;
3. it writes the spare words from word ``S/WB`` on: address tag, CRC, parity of ``P(t_dst)``
   bytes, then zero bytes to the end of the last word of ``A(t_dst)``; ``enc_done`` follows
   the acceptance of the last spare word.

The channel sends ``A(t_dst)`` bytes per sector from words ``0 .. ceil(A(t_dst)/WB) - 1``,
the last word's bytes beyond ``A(t_dst)`` not at all. Every byte it sends is therefore
corrected data or written by the encode job, and none of the source's spare region leaks:

=============  =====  ================  ==================  ======================  ========
Configuration  WB     data words        ``t``: area words   spare words written     words
                                        (``A(t)``)                                  sent
=============  =====  ================  ==================  ======================  ========
datacenter     64     0 .. 15           40: 18 (1,102)      16, 17                  0 .. 17
datacenter     64     0 .. 15           72: 19 (1,158)      16, 17, 18              0 .. 18
boot           8      0 .. 63           4: 66 (527)         64, 65                  0 .. 65
boot           8      0 .. 63           8: 67 (533)         64, 65, 66              0 .. 66
=============  =====  ================  ==================  ======================  ========

With source 72 and destination 40 (datacenter), word 18 still holds the source's last
parity bytes and is never read; words 16 and 17 are rewritten whole. With source 40 and
destination 72, word 18 held whatever the slot's earlier use left, and the encode job
writes it whole before the channel reads it. A decode job's results come only after its
correction's last buffer write, and the encode jobs are queued after the outcome, so the
encode reads see every correction; a slot is never held by two codec jobs (the codec's
slot tracking, Aborts). Mixed ``t`` between decode and encode jobs needs nothing new: every
lane, solver and Chien engine takes its own ``t`` per job.

PHY adapter and channel sequencer
---------------------------------

No change. The copyback's read is a read operation of the source die: the receive path
descrambles with ``idn_scr_seed(source die, block, page, sector)`` and counts the zero bits
for the erased check as for any read. Its program is a program operation of the
destination die: the transmit path scrambles each area with
``idn_scr_seed(destination die, block, page, sector)`` at the area start, sends ``A(t_dst)``
bytes per sector at column ``i * A(t_dst)`` (change write column or FFh fills for holes, as
for any program with a sector mask) and frees each slot with ``prog = 1`` once its last word
was read. The sequencer cannot tell a copyback's operations from others, and needs not.

DMA
---

Decision: the DMA's program path provides the re-encode (it moves no AXI data for it), and
its failed-fetch path frees a discarded chain. Reasons:

* the codec has one encode port, driven by the DMA; a second source of encode jobs (the
  recovery engine) would need an arbiter in the codec and a second route for ``enc_done``;
* the DMA already matches ``enc_done`` to its program entries and raises ``prog_ready``,
  the scheduler's data-ready, and ``PROG_READY`` to the recovery engine;
* its chain free (``idn_dma_prog_free``) walks a chain with ``prog = 1``, reading each
  successor before the free, which is what a discarded copyback chain needs;
* its stop state already makes a fetch of an aborted tag start in error, whatever the
  order of the abort and the fetch.

A fetch with ``reenc`` takes a program entry (one of ``NPROG``) like any fetch. It looks up
no scatter list and issues no AXI read. Each selected sector (lowest index first) takes a
sector entry with the slot from the chain walk and no words to request: it is landed at
once and waits for the encode job register (``idn_enc_job_t``: slot, tag, dense sector,
``t`` and ``atag`` of the fetch, i.e. the destination's), which frees the sector entry. The
entry retires after the last ``enc_done`` with ``prog_ready`` and ``PROG_READY``, as after
a fetch. A fetch with ``reenc`` and ``discard`` is taken in error: no sector, the chain
freed, ``DRAINED`` and ``prog_ready`` with ``err``, exactly the path of a fetch accepted
while its tag is stopped. An abort of the tag during a re-encode marks the entry in error
as for a fetch: no further encode job, the queued ones counted back, then the chain free,
``DRAINED`` and ``prog_ready_err``. The XOR taps are not used (a copyback carries no XOR
control).

A re-encode holds a program entry for about ``popcount * 129 / NUM_LANES`` cycles of
encoding (datacenter, a two-plane page: about 1,050 cycles), and never an AXI ID or a
scatter-list lookup, so it takes nothing from the fetch throughput of host programs.

Buffer manager
--------------

No change. Every slot of a copyback is reserved once, in the copyback's program-class grant,
and freed once with ``prog = 1`` (destination channel or DMA), so the program-held count and
the quota stay exact: a copyback holds at most its own count of quota slots from its grant
until its program's data input (or its discard), and no copyback slot is ever a read-class
slot (retries reserve nothing).

Registers and interrupts
------------------------

No new register and no new interrupt. A copyback counts in ``CMD_COUNT`` programs, and in the
non-OK counter when it completes with another status. ``PROG_QUOTA`` bounds the slots of
programs and copybacks together. A die timeout of either die of a copyback is logged as any
die timeout (``ERR_LOG0/1``: tag and the timed-out die) and sets ``CH_RESET``.

Liveness
--------

This extends the scheduler's liveness argument (die scheduler chapter, Liveness; the order
there: reservation port, slots and program quota, the die, the channel bus). The claim: a
copyback's two entries are each issued or cut in bounded time, it holds quota only while it
waits for resources further down the list, and its program entry waiting for data never
blocks its read, on one die, on one channel or across channels.

*No cycle through the block CAM.* Every CAM dependency points to an older command (command
order is the acceptance order, and the age of each die's entries follows it); a copyback's
program entry does not depend on its own read entry. A copyback's read entry waits only for
older entries of its die; its program entry waits for older entries of its die and for its
own read's data. So along any chain of waits the pair (command age, read before program)
strictly decreases and no wait comes back: copybacks crossing each other (``A`` block ``X``
to ``B`` block ``Y``, then ``B`` block ``Y`` to ``A`` block ``X``) run in command order.

*The waiting program entry never blocks its read.*

* Same die: a program entry in ``CB_WAIT`` (or ``QUEUED``) is not ready, so it is never the
  die's candidate, never a two-plane partner (copybacks do not merge), gives no ``cache``
  and holds no die state; the read entry does not depend on it. Both entries take queue
  entries, but both were inserted together, so a full queue holds no entry that waits for
  a command not yet accepted, and the read entry is issued under the die's ordinary rules
  (reads first). The in-flight bound counts the read entry like a read; the program entry
  counts only once issued.
* Same channel: an entry that is no candidate never takes the channel's output register,
  the builder or the sequencer's pending register of its die.
* Across channels: the program entry holds nothing of its channel; the read depends only on
  the source die and channel. The outcome then depends on the codec (which never waits for
  the scheduler), the recovery engine (whose retry port and ``cb`` port are always ready)
  and the DMA's re-encode (no AXI; encode jobs drain through the lanes).

*No deadlock against the program quota.* The copyback's read holds program-quota slots
before its program has data. It is granted, like a program, only when its program entry
reaches no read without slots and its read entry is eligible (Reservation), so from its
grant on everything it waits for is down the list:

* the read waits for its die (bounded: reads first, operation times, the suspend limits; a
  copyback read triggers no suspend) and its channel;
* the retries wait for the source die's retry queue and sequence, and reserve nothing: the
  re-read runs on the copyback's chain. This is why a copyback's attempt re-reads the whole
  selection: a partial re-read on a fresh chain would reserve slots while the copyback
  holds quota, and with the quota full of such copybacks none would get them;
* the outcome, the fetch and the re-encode wait for units that never wait for a
  reservation (recovery engine, fetch sender, DMA, codec);
* the program waits for its die and channel, as a program holding quota does.

So its quota drains (slot by slot during its data input, or at once by the discard) in
bounded time whatever else holds quota. Programs and copybacks reserve in command order per
die (a copyback in the order of both its dies) and a head that may not reserve blocks only
the program class, never a read reservation, which the quota limit keeps room for
(``BUF_SECTORS - MAX_RD``). A retry sequence of a host read that holds a die while copyback
programs for that die wait with their slots does not wait for those slots: copyback slots
are program-class slots, within the quota, and the host read's retry reservation needs read
room only, which draining reads reach.

*Front end.* Both credits in one cycle, one credit hold at a time (Front end, above): no
cycle of holders, and the scheduler drains its queues without the front end.

*What the assertion checks.* Each die engine's entry array (``idn_sched_ent``) keeps one
counter per entry (the ``LIVE_BOUND`` check). For a copyback:

* read entry: as any entry, issued, cut or freed within ``LIVE_BOUND`` cycles of its insert
  while its channel is not in reset;
* program entry: the same bound, counted in every state except ``CB_WAIT`` (there it waits
  for the recovery engine, outside the unit), while the destination channel is not in reset;
  and ``CB_WAIT`` is left within ``CB_BOUND`` cycles (a new parameter of ``idn_sched``, 0
  disables it) while the source channel is not in reset: the bench sizes it from its
  recovery model (attempts allowed times the longest attempt: set features, array time,
  data output, the model's decode latency and the die's earlier retry requests);
* a copyback program entry enters ``CB_WAIT`` only from the grant of its copyback, every
  outcome on ``cb_i`` finds it there, and there it is never a candidate, a partner or a
  cache follower; the read entry is never offered to the read class and its chain is never
  released (``res_rel_o``).

In the scheduler bench the bound of a test with copybacks counts the copyback's
grant-to-release time in place of a program's where it is longer (the source die's wait, an
erase; the attempts, array time, channel time and the recovery model's latency each; the DMA
model's re-encode latency; the destination die's wait, an erase; its channel time), and the
grants ahead across the dies that copyback read entries chain through the program order of
their source dies; tests without copybacks keep the program bound (scheduler chapter,
Test).

Throughput and the copyback rate
--------------------------------

A two-plane copyback moves ``2 * SPP`` sector areas out of the source die and into the
destination die: ``32 * A(40) = 35,264`` bytes each way at ``t = 40`` datacenter, 8,816
cycles of each channel's bus at 4 bytes per cycle. With sources on one channel of a pair and
destinations on the other the two buses overlap, so a pair moves at most one page of 32 KiB
per 8,816 cycles (3.72 bytes of sector data per cycle); four pairs (datacenter) 14.87 bytes
per cycle; one pair (boot: ``8 * A(8) = 4,264`` bytes, 1,066 cycles, 4 KiB of data) 3.84.
With four dies per channel the dies are not the bound: at the bus bound each die has one
copyback every 35,264 cycles (four pages' bus time), against the 12,816 cycles a source die
needs (tR 4,000 and its data output) and the 20,816 a destination die needs (its data input
and tPROG 12,000). Nor is the quota: a copyback holds its 32 slots from its grant through
tR, its data output, its last sector's decode, the re-encode (about 1,050 cycles) and its
destination's data input, about 18,400 cycles counting half of the data input (its slots
free as they are sent); at the bus bound of four pairs about 8.3 copybacks hold slots,
about 270 slots, within ``PROG_QUOTA`` 352. In boot the quota (8 slots) holds one
two-plane copyback, so the rate is bounded by one copyback's latency, not by the buses.

The rate is measured (``top_cb_rate_{dc,boot}``, top-level test plan): a stream of
two-plane copybacks, each die of a source channel to the same die of its pair's
destination channel, all posted at the start; the window starts when every source die has
had its first copyback completed and ends at the last completion; the test prints the
copybacks completed in the window, the window in cycles, the rate in copybacks per 100,000
cycles and in bytes of sector data per cycle, and the bus bound above. The requirements give no
copyback figure, so the rate is printed, not checked; the test checks the data and the
completions.

*Programs beside copybacks.* A two-plane copyback takes as much bus time as two program
pages (its data output on the source channel, its data input on the destination channel)
and holds 32 slots of the program quota from its grant to its data input. In the mix of
``top_cb_prog_mix_dc`` (every die: 12 two-plane program pages, four copybacks out of it and
four into it) a channel carries 48 program pages and 32 copyback pages, 80 * 8,816 = 705,280
cycles of its bus, so while the copybacks run beside the programs the programs take at most
12,582,912 / 705,280 = 17.8 bytes per cycle from AXI (29.7 for the programs alone at the
same bus bound); the requirements' 24 for programs would need about three quarters of the
copybacks' bus time after the programs' last data. Measured (``top_cb_prog_mix_dc``, make
test-long): 19.19 bytes per cycle over the whole run of 657,263 cycles and 17.96 in the
steady window, all 128 copybacks ``OK``, with a copyback whose source die has an active
program or erase ranked as a busy die's in the program choice (Reservations, rule 2 of the
die scheduler chapter's program head), so that a copyback's read is not granted to wait on
a busy source die with its slots held while another die's program fits (the mechanism of
the gain was not traced). Before that rank: 13.39 and 12.14 over 941,903 cycles (``+trace_top``: the
buses 61 to 65% busy up to the last program's data input, the program room below one page
in 90% of the samples, the copybacks holding 4.3 chains, 138 slots, on average, each from
its grant to its program's issue plus half its data input, 54,232 cycles median from grant
to its program's ``OP_DONE`` against about 18,400 for the copyback alone); 7.93 and 7.42
over 1,590,447 cycles while a die offered no program behind a copyback at the head of its
order.

Interface changes
-----------------

For the RTL (``idn_pkg`` and the unit ports):

* ``idn_nop_e``: ``IDN_NOP_COPYBACK`` (a command kind from the front end to the scheduler and
  the recovery engine's snoop only; it never appears in an ``idn_op_t``).
* ``idn_cmd_t``: ``dst_die``, ``dst_block``, ``dst_page``, ``dst_t`` (zero for other kinds).
  The scheduler's command store and the recovery engine's snoop carry them.
* ``idn_prog_fetch_t``: ``reenc`` (the slots hold corrected data: no AXI, encode jobs only)
  and ``discard`` (with ``reenc``: free the chain, answer ``prog_ready_err``).
* ``idn_cb_done_t`` (tag, ``ok``): the recovery engine's ``cb_o/cb_valid_o/cb_ready_i`` to
  the scheduler's ``cb_i/cb_valid_i/cb_ready_o`` (``cb_ready_o`` constant high, asserted).
* ``idn_op_t``, ``idn_op_ev_t``, ``idn_retry_req_t``, ``idn_res_req_t``, ``idn_res_rel_t``,
  ``idn_enc_job_t``, ``idn_free_req_t``, the buffer, codec, channel and PHY ports:
  unchanged.

Known limits
------------

* Same-block order on the source die is kept up to the read entry's ``OP_DONE``; the
  copyback's retry re-reads run later and are not ordered against operations to the source
  block dispatched in between (the limit of reads, die scheduler chapter). Firmware erases
  or programs a copyback's source block only after the copyback's completion, as it would
  after a read it relies on.
* A copyback's retry re-reads every selected sector, not only the failed ones: it costs the
  data output of the sectors already good, and a sector good at one level must be good
  again at the level that clears the others.
* An aborted copyback whose program is ready or running runs to its end (as an aborted
  program holding slots does) and reports its real status.
* A ``PROG_FAIL`` leaves the destination page in an undefined state; the source is intact.
* A copyback takes no part in XOR parity (its byte 15 must be zero): when firmware moves a
  member page of a stripe by copyback, it keeps the stripe's parity itself (the page data
  is unchanged, only its place).
* The block refuses a copyback onto its own source page (``INVALID``) but checks nothing
  else of the destination's state: a copyback onto any other page already programmed is the
  firmware's error (the die reports what it reports), as for a program.

Verification
------------

The tests are listed in the test plans: the scheduler bench (NAND test plan, Die scheduler
bench: copyback) and the top level (top-level test plan, Copyback). Besides them, the unit
benches add: ``fe_cb_{dc,boot}`` (front end: every invalid rule of opcode 12; both credits
taken in one cycle; a copyback whose two die queues are full while other rings keep
posting to one of its dies is dispatched within the bound that the credit hold gives;
the completion class), ``rec_cb_{dc,boot}`` (recovery engine: no delivery and no free for a
copyback's results; whole-mask retry requests; the outcome once; each error case's status,
``result`` and ``erased_mask``; the completion waits for the DMA's answer, the program half
and the release) and ``dma_cb_{dc,boot}`` (DMA: a re-encode fetch issues no AXI read and
one encode job per sector with the destination's ``t`` and address tag; a discard frees the
whole chain with ``prog = 1``; an abort during the re-encode). The reference model of the
top level predicts a copyback's completion and, after its program, checks the destination
page on the die as after any program (data, address tag, CRC and parity of ``t_dst``,
descrambled with the destination's seed).

Built in this version
---------------------

Built in every unit, as the sections above specify, with the corrections marked in them:

* front end: validation of opcode 12 (a copyback onto its own source page invalid), both die
  credits in one cycle, the credit hold and its bar after a release (``idn_fe_cred``; the
  shares and the dispatch bounds they give are in the front-end chapter), the command
  with the destination fields, no command in the cycle after a copyback, the
  ``NODATA_CHARGE`` on the program bucket, completion class program;
* die scheduler: the read entry and the program entry of one tag, the program-class
  reservation in the program order of both dies (in place of the order FIFO) once the read
  entry is eligible, ``CB_WAIT``, re-reads on the copyback's own chain (tag-indexed head
  RAM), the outcome port ``cb_i``, the re-encode and discard fetches, ``CB_BOUND``, and the
  assertions of What the assertion checks, except that "its chain is never released" holds
  by the construction of the release logic and has no assertion of its own;
* recovery engine: the read half without deliveries or frees, whole-mask retries, the
  outcome once through ``cb_o``, the program half and the completion rules. Where the
  section leaves a case open: a ``CUT`` of a read entry of a tag that was not aborted decides
  ``RESET_ABORT``, and only the first end of the program half counts;
* DMA: the re-encode fetch (no scatter-list lookup, no AXI read, one encode job per sector
  with the destination's ``t`` and address tag), the discard fetch and the abort during a
  re-encode;
* top level: the recovery engine's ``cb_o`` joined to the scheduler's ``cb_i`` in both
  configurations.

Tests (test plans: Die scheduler bench: copyback; Copyback: front-end, recovery-engine and
DMA benches; top-level Copyback): ``sched_cb_*``, ``fe_cb``, ``rec_cb``, ``dma_cb`` and the
``top_cb_*`` and ``top_random_cb_*`` tests, each in both configurations, in ``make test`` and
(the longer datacenter ones and ``top_cb_rate_dc``) ``make test-long``. Results of this
version are in the README (Status and Measured figures).

Tested at the top level in this version besides the tests above: a copyback program waiting
in the sequencer behind a cache program during a channel reset (``top_cb_cache_reset``), die
timeouts in the random copyback test (``top_random_cb_t1``), a timeout of a copyback's set
features in its retry sequence (``top_cb_feat_tmo``), a copyback onto its own source page
(``top_cb_self``; front-end bench ``fe_cb``) and the fairness of the credit hold and its bar
(``top_cb_fair``; front-end bench ``fe_cbfair``, ``fe_cbfair_rand``). Not tested: a
copyback's set features timeout in the scheduler bench (its recovery model does not model
an attempt ended by its own set features); status failures and aborts combined with die
timeouts in one random run. With reads of three rings streaming to a copyback stream's
source and destination dies (``top_cb_fair`` with ``+rd=both`` in boot), the reads fill the 16 slots
and a read asks at every free port, so the free count reaches a one-plane copyback's four
slots only in the cycles in which a read is granted them; the copyback's program-class
reservation then waits on the reads' grants, which the die scheduler bounds (die scheduler
chapter, Reservations: reads overtaking an offer). A program entry in ``CB_WAIT`` counts as
an active program of its die in the program choice, so a program of another command avoids
that die while the copyback's read runs.

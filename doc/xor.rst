XOR engine
==========

The XOR engine (``idn_xor``) accumulates the sector data of the member pages of a stripe
into a context, for parity across dies and for the rebuild of a lost page: the XOR of a
stripe's surviving pages (data and parity) is the lost page. It holds the contexts in
single-port RAM, takes two accumulate streams, clears and reads out contexts on command
and keeps per context two counts of outstanding accumulates (their words, their outcomes)
and a poison flag. It is built
as a unit with its own bench and integrated at the top level in both shipped configurations:
the front end registers the accumulates and orders the parity programs and read-outs, the
DMA feeds both streams and fills parity programs' slots, the read-out unit writes contexts to
host memory (see Integration, below).

The unit has three modules: ``idn_xor`` (input FIFOs, stream arbitration, the
read-modify-write pipeline and the two RAM banks), ``idn_xor_ctx`` (command port, counts,
poison flags, status vector) and ``idn_xor_sweep`` (clear and read-out sweeps, read-out
FIFO).

Contexts
--------

A context is one two-plane page of sector data, sector data only (no metadata, CRC or
parity: a parity page is an ordinary page on flash, encoded with its own address tag, CRC
and parity). Sector ``i`` of a member page goes into sector ``i`` of the context; sector
indices are dense, ``p * SPP + i`` for sector ``i`` of plane ``p``, as in the DMA's events.
The word of the context is the buffer word (``AXI_DW`` bits).

============================  ======================  ======================
Figure                        datacenter              boot
============================  ======================  ======================
contexts (``idn_xor_ctxs``)   4                       1
sectors per context           32 (2 x 16)             8 (2 x 4)
words per sector              16 of 512 bits          64 of 64 bits
words per context ``CW``      512 (32 KiB)            512 (4 KiB)
RAM                           128 KiB                 4 KiB
banks                         2 x 1,024 x 512 bits    2 x 256 x 64 bits
clear                         256 cycles              256 cycles
============================  ======================  ======================

The context count is a function of the configuration (``idn_xor_ctxs``: four with eight
channels, one otherwise) until the configuration struct gains a field for it. The
elaboration checks: a legal configuration, ``word_t`` of ``AXI_DW`` bits, words per sector
(at least two) and sectors per page powers of two, one, two or four contexts.

Ports
-----

The port structs are in ``idn_pkg`` (XOR engine block); the data words are the
``buf_word_t`` of the configuration, passed as the type parameter ``word_t``.

===================  ===========  ============================================================
Port                 Direction    Content and handshake
===================  ===========  ============================================================
``cmd_i``            in           ``idn_xor_cmd_t``: ``op`` (``IDN_XOR_ACC``, ``IDN_XOR_CLEAR``,
                                  ``IDN_XOR_READOUT``), ``ctx``, ``clear``, ``outc``;
                                  valid/ready
``sw_i[2]``          in           ``idn_xor_sw_t``: ``ctx``, ``sect``, ``word``, ``last``, with
                                  ``sw_data_i``; valid/ready; stream 0 program data as fetched,
                                  stream 1 corrected read data as delivered
``poison_i``         in           ``idn_xor_poison_t``: ``ctx``, ``cancel``, ``done``,
                                  ``clean``; valid only, one per cycle, always taken (the
                                  DMA's poisons)
``pout_i``           in           ``idn_xor_poison_t`` as ``poison_i``, a port of its own
                                  (the recovery engine's outcomes), taken in the same cycle
``ro_o``             out          ``idn_xor_ro_t``: ``sect``, ``word``, ``last``, ``poison``,
                                  with ``ro_data_o``; valid/ready
``st_o[NCTX]``       out          ``idn_xor_st_t``: ``state`` (``IDN_XST_IDLE``,
                                  ``IDN_XST_ACC``, ``IDN_XST_POISONED``), ``busy``,
                                  ``cnt_zero``, ``cnt`` (9 bits)
===================  ===========  ============================================================

Commands
~~~~~~~~

* ``IDN_XOR_ACC`` registers one accumulate: the word count of the context rises by one in
  the cycle after the handshake, and with ``outc`` the outcome count too (its outcome will
  come on an outcome port). Without ``clear`` it is taken at once, whatever the counts.
  With ``clear`` (the first accumulate of a stripe) the context is cleared first, as by
  ``IDN_XOR_CLEAR``, then counted.
* ``IDN_XOR_CLEAR`` writes zero to every word of the context and resets its poison flag.
* ``IDN_XOR_READOUT`` sends the context to the read-out stream, word 0 of sector 0 first,
  ``CW`` beats in context order with ``last`` on the final one. A context poisoned at the
  handshake sends one beat with ``poison`` and ``last`` set and a zero data word, and no
  data.

A clear, an accumulate with clear and a read-out wait (``cmd_ready_o`` low) until both
counts of their context are zero, that is until every accumulate registered before them has
written its last word or was cancelled and has had its outcome, and until no other clear
or read-out runs. The
command port then holds its head: the integration presents such a command only when the
context's ``cnt_zero`` is high (the engine reports it per context), so that a waiting
parity program or read-out holds no other command. ``cmd_ready_o`` depends on the
presented command (its operation and context), never ``cmd_valid_i`` on ``cmd_ready_o``.

Streams
~~~~~~~

Each stream word XORs into the context word of the same context, sector and word index.
The sender registers the accumulate with ``IDN_XOR_ACC`` before its first word and flags
its final word with ``last``; the count falls by one when that word is written to the RAM.
Words of one accumulate come on one stream, in any order (the DMA's program data returns
per request in any order); only the ``last`` word must be the final one of its accumulate.
The engine keeps each stream's order, so when the count of a context is zero every word of
its registered accumulates is in the RAM. XOR
commutes, so the accumulates of one context may complete in any order. The engine never
drops or reorders a stream's words; both streams may address the same context word in the
same cycles (Read-modify-write, below).

Poison and outcome
~~~~~~~~~~~~~~~~~~

Both ports take one ``idn_xor_poison_t`` per cycle each, always, in the same cycle: a word
with ``clean`` low marks its context poisoned; ``cancel`` ends the words of one registered
accumulate that sends no further word (word count minus one); ``done`` is the outcome of one
accumulate registered with ``outc`` (outcome count minus one), its poison applied in the
same cycle. In the integration the DMA's poisons come on ``poison_i`` (an accumulating
delivery or program fetch that ended in error; ``cancel`` for a final sector's delivery
that ends without its last word) and the recovery engine's
outcomes on ``pout_i``, one per accumulate at its completion. Poison stays until the next
clear (or accumulate with clear). Reset marks every context poisoned, with both counts zero:
the RAM content is undefined until the first clear.

A cancel can end a read whose words are still on their way: they pass the DMA's stream-1
FIFO, the cancel comes on a poison port (the recovery engine's at the read's completion,
the DMA's at a final sector's retire). The DMA retires a delivery only once its words have
left its stream FIFO (DMA chapter, XOR stream 1), so when the cancel comes every word of the
read is in the engine's stream-1 input FIFO or pipeline, or written. The engine counts per
context its stream-1 words from the input FIFO to the write in S3 (at most five); a cancel of
a context with such a word is held (a count of held cancels per context) and lowers the word
count in the first cycle the context has none, a cancel of a context without one in the
cycle it comes. So the word count reaches zero, and a clear, read-out or accumulate with
clear of the context is taken, only after the cancelled read's last word is written: none
of its words can land in the next stripe. ``a_no_sweep_held1`` checks that no such command
of a context is taken while a stream-1 word of it is in the engine; ``a_held_in_count`` that
held cancels never exceed the word count. The hold adds no cycle when the read's words are
already written; a cancel held waits at most for the words in the engine (five) and for the
sweep that holds them.

Ordering by construction: a clear, and every waiter, waits for the outcome count at zero,
and the outcome of an accumulate carries its poison. So a poison of an accumulate reaches
the flag no later than the cycle its outcome ends the wait, and the wait's command is taken
at the earliest the cycle after (``cmd_ready_o`` is from the registered counts): a waiter
sees every poison of the accumulates it waited for. And a poison can come only while an
outcome of its context is pending (the DMA's poisons precede the DMA's answers, which
precede the recovery engine's completion), so none lands on a context cleared after its
accumulate. With ``ORDERED`` set (the default; the unit bench clears it, as its tests poison
freely) ``a_poison_owned`` checks that every poison or cancel finds a pending outcome, and
``a_no_poison_at_clear`` that no poison comes in the cycle of a clear.

State
~~~~~

``st_o`` is read as a register: per context ``state`` is ``POISONED`` when the flag is
set, otherwise ``ACC`` while a count is non-zero, otherwise ``IDLE``; ``busy`` is high
while a clear or read-out of the context runs (from the cycle after the command's
handshake until the last row is cleared, or the last word read is in the read-out FIFO); ``cnt`` is the larger of the two
counts and ``cnt_zero`` is high when both are zero. A count over ``NUM_TAGS`` or below zero
is an assertion failure (more accumulates than tags, a last word, cancel or outcome without
an accumulate).

Banking
-------

A read-modify-write stream at one word per cycle needs one RAM read and one RAM write in
every cycle: the read of the word entering the pipeline and the write of the word leaving
it. A single-port macro does one of the two, so the context RAM is two banks: bank ``b``
holds the context words whose data word index has bit 0 equal to ``b``, at row
``ctx * CW / 2 + k / 2`` for context word ``k = sect * WORDS + word`` (shifts only: every
size is a power of two).

The pipeline writes a word three cycles after it reads it (stage S0 reads, S3 writes).
A stream's words of one sector in order, ``w, w + 1, ...``, are read in S0 while S3 writes
the word three places earlier, ``w - 3``, whose bit 0 differs: the odd distance puts the
read and the write of every cycle into different banks, so in-order words never wait. Any
word whose bank is the one S3 writes in that cycle waits (or the other stream's word goes);
that happens only for out-of-order words, for a switch between the streams, and for a word
three places after a word of the same bank. The two streams together therefore move one
word per cycle at most: four RAM accesses per cycle would need four banks and still collide
on arbitrary addresses.

Each bank is one ``idn_ram_sp`` of ``NCTX * CW / 2`` rows: 1,024 x 512 bits (datacenter;
with the ASAP7 macros, ``fakeram7_256x256`` tiles, two columns by four rows per bank) and
256 x 64 bits (boot; ``fakeram7_256x32`` tiles, two columns).

Read-modify-write
-----------------

Each stream enters a two-entry FIFO (ready from state only: a stream that sends one word
per cycle is never stalled by the FIFO while it is drained every cycle). Four stages:

* S0: one head word is chosen and its bank read. A stream goes first for up to 16 words in
  a row while both have a word that may go, then the other stream goes first: neither waits
  longer than 16 words. A head waits while a clear or read-out is pending or runs, and while
  S3 writes its bank.
* S1: the RAM word is registered (the macro output is not used in the same cycle as the
  XOR). The forwarding matches for S2 are formed here: the word in S2 will be in S3, the
  word in S3 in S4, when this word is in S2.
* S2: the data word XORs into the old word. The RAM read of this word missed the writes of
  the two words issued just before it (in S3 and S4 now): the old word is the S3 result if
  that word has the same address, else the S4 result (the word written in the previous
  cycle) if it matches, else the RAM word. A word three places before has the same bank as
  a same-address word and so never issues three cycles before it. So two streams on one
  context word, and one stream repeating a word at any distance, accumulate every word
  exactly once, in issue order.
* S3: the result is written; the last word of an accumulate lowers its context's count.

A word taken at cycle ``c`` issues at ``c + 1`` at the earliest and is written at
``c + 4``; the count falls at ``c + 5``.

Timing at 400 MHz: S0 is a two-way choice from registered FIFO heads and the registered S3
bank; the RAM data is registered before the XOR; S2 is a 3:1 word mux on registered select
bits and a 512-bit XOR, then a register; S3 writes from a register.

Sweeps
------

A clear, accumulate with clear or read-out starts a sweep at its handshake. The sweep first
waits for the pipeline to empty (stream words are held from the cycle after the handshake
on, so at most three cycles), then owns both banks:

* A clear writes zero to one row of each bank per cycle: ``CW / 2`` cycles (256 in both
  configurations); ``xor_clear_dc`` and ``xor_clear_boot`` measure 258 cycles from the
  command's handshake to the first cycle the bench samples ``busy`` low (the drain, the
  256 rows and the bench's sampling at the falling edge).
* A read-out reads one word per cycle, alternating the banks, into a four-entry output
  FIFO; a word is read only while the FIFO has room for the words held, the word in flight
  and this one, so the consumer's back-pressure never loses a word. With the consumer
  always ready ``xor_tput_dc`` and ``xor_tput_boot`` measure the last of the ``CW`` (512)
  beats 515 cycles after the command's handshake.

Streams of other contexts wait while a sweep runs (both banks are the sweep's): a clear
holds them ``CW / 2`` cycles, a read-out ``CW`` cycles or longer under back-pressure.

Throughput
----------

Measured by ``xor_tput_dc`` and ``xor_tput_boot`` (cycles of the bench's handshakes):

* one stream, two member pages back to back (1,024 words): 1,024 cycles from the first to
  the last handshake, no stall cycle; the other stream alone: 512 words in 512 cycles;
* both streams at once, one page each (1,024 words): 1,024 cycles (one word per cycle in
  total; each stream is back-pressured to half its rate);
* read-out: 512 beats, the last 515 cycles after the command's handshake.

Assertions
----------

At the end of each module: stream and command words held stable while waiting, context,
sector and word indices in range, the grant one-hot, the read and the write of one cycle in
different banks, no stream word in the banks during a sweep, the read-out FIFO never full
at a returning word, the read-out beat stable under back-pressure, a sweep started only
while idle, counts neither below zero nor above ``NUM_TAGS``, and (``ORDERED``) every
accumulate registered with its outcome, every poison and cancel with an outcome pending and
no poison in the cycle of a clear.

Integration
-----------

How the engine serves the descriptors (the XOR control byte and the XOR read-out opcode
of the interfaces chapter). The unit above is built and has its bench; what of this
section the RTL of this version builds is stated at its end.

Operations
~~~~~~~~~~

* Accumulate on a program (``xop`` 1): the program runs as any program; each fetched
  sector's data words also go to stream 0 as they are written into the slot. The slot's
  metadata, CRC and parity are the encoder's and are never accumulated.
* Accumulate on a read (``xop`` 1): the read runs as any read; each delivered sector's
  corrected data words (all ones for an erased sector) also go to stream 1 as the DMA reads
  them from the slot for host memory.
* Accumulate-only read (``xop`` 2 on a read): the read runs as any read, with read retry per
  its policy, but no sector goes to host memory: the DMA reads each good sector's slot into
  stream 1 and frees the slot. The scatter list is ignored.
* Parity program (``xop`` 2 on a program): the program's reserved slots are filled from the
  context (a read-out into the slots) instead of from host memory, then encoded and
  programmed as usual. The scatter list is ignored.
* XOR read-out (opcode 11): no NAND operation; the selected sectors of the context go to
  host memory through the scatter list as a read's sectors would.
* ``clear`` on an accumulate: the context is cleared (and its poison flag reset) before this
  command's words accumulate.

Ordering
~~~~~~~~

Accumulates are registered with the engine (``IDN_XOR_ACC``, count plus one) when the front
end dispatches them, in descriptor fetch order. A parity program or an XOR read-out waits in
the front end until the count of its context is zero, that is until every accumulate of that
context fetched before it has finished (written its last word, or been cancelled) and
completed (its outcome, with its poison, is in); only that
command waits: its ring goes on (the front end holds one waiting parity program or read-out
per context aside; a second one for the same context holds its ring until the first has read
the context). While a parity program or read-out of a context is dispatched (from its
consumption into the aside slot) and has not read the context, later accumulates of that
context wait in the front end (they hold their ring), so a clear of the next stripe cannot
overwrite the parity before it is read. Accumulates of other contexts are not held.

The context is read (``IDN_XOR_READOUT``) only once the command's slots are reserved, so the
read-out sweep, which holds both banks, never waits on a buffer reservation: a program that
waits for slots never blocks the accumulates that free other slots.

Errors, aborts and poison
~~~~~~~~~~~~~~~~~~~~~~~~~

One rule for every cause, as the architecture states it for aborts and failed members:

* *An accumulate whose command completes with any status other than* ``OK`` *poisons its
  context*, whatever ended it and in whatever phase: an uncorrectable member read after the
  retry policy, an AXI error on its fetch or delivery, an abort (queued, during its data
  transfer, after its last word reached the context, during its array program when that
  changes its status), a timeout, a channel reset, a program failure on the array. This
  covers the architecture's rule (a poison when any of its words reached the context) and
  its list of errors (an uncorrectable member, an AXI error on a fetch and an abort of an
  accumulate poison in every phase): one that failed before any of its words reached the
  context poisons too, since the stripe then lacks a member. An accumulate that completes
  ``OK`` never poisons.
* *An abort removes a queued XOR command in any phase*: in the front end's aside slot, in
  the scheduler's queue, in the read-out unit. *A parity program or XOR read-out aborted in
  any phase completes* ``ABORTED``, *releases every lock and count it holds and leaves its
  context as it was* (neither cleared nor poisoned), also when part of its data already
  moved (part of a parity page programmed, part of a context written to host memory). A
  parity program or read-out never poisons its own context.
* *The poison of an accumulate reaches its context before any parity program or read-out
  that waited for that accumulate reads the context*, so such a waiter completes
  ``XOR_POISONED`` and moves no data (the parity program issues no NAND operation and frees
  its slots; the read-out writes nothing to host memory); and *no poison lands on a context
  cleared after its accumulate was registered*. Both by construction: the count that the
  waiters and clears wait for falls only with the accumulate's outcome, which carries its
  poison (Poison and outcome, above).
* A poison sets ``IRQ_STATUS.XOR_POISON`` (error interrupt when enabled).

Registers
~~~~~~~~~

``XOR_CTX[c]`` (registers chapter) reads ``st_o[c]``: state, busy and the count.

Sizes and throughput
~~~~~~~~~~~~~~~~~~~~

The engine moves one word per cycle over both streams: 64 B per cycle in datacenter,
against the 24 B per cycle of the program acceptance figure and the 26 B per cycle of the
read acceptance figure; both with every command accumulating stay targets of the top level
(program acceptance setup with every program accumulating into the four contexts: at least
24 B per cycle taken from AXI, steady and over the run; reads that accumulate: at least
26 B per cycle delivered in the read acceptance setup).

Microarchitecture
~~~~~~~~~~~~~~~~~

Where each operation runs:

* Front end (``idn_fe_check``, ``idn_fe_disp``, ``idn_fe_xor``; built). The parameters
  ``XCTX`` (contexts), ``XPRG`` (programs with XOR control served) and ``XRO`` (XOR
  read-outs served) make the XOR control bytes the block cannot serve invalid. The check
  validates byte 15 by the invalid rules of the interfaces chapter and classifies the
  command: an *accumulate* (a
  read with ``xop`` 1 or 2, a program with ``xop`` 1) or a *waiter* (a parity program, an
  XOR read-out). The front end owns the engine's command port: an accumulate is
  registered (``IDN_XOR_ACC``, ``ctx``, ``clear``) by a handshake in the cycle it issues to
  the scheduler (the dispatch waits in a state of its own until the engine takes it), so
  accumulates register in dispatch order, which is fetch order per ring. The XOR control
  travels in the tag table with the scatter list (``idn_sgl_t.xctl``, zero for opcodes
  without XOR control): the DMA reads it per tag for every delivery and program fetch.
* Per-context wait (built). A waiter is consumed from its ring into its context's *aside
  slot* (one per context: tag, command); its ring goes on. It leaves the slot when the
  context's ``cnt_zero`` is high: a parity program goes to the scheduler as a program
  (taking a die credit), an XOR read-out goes out on the front end's read-out request
  port (``idn_xro_req_t``: tag, context, sector mask). From its consumption until the
  context has been read (the reader's ``IDN_XOR_READOUT`` taken by the engine, through the
  front end's read request port ``xrd``, merged with the accumulates onto the command
  port), or until the waiter's completion request if it ends without reading (aborted in
  its slot, cut in the scheduler's queue, aborted in the read-out unit before its read),
  the context is *locked*: an accumulate of that context makes its ring wait, and so does a
  second waiter of that context (a second waiter leaves its ring once the first has read
  the context or completed). An abort of a waiter in its aside slot is applied there: the
  slot leaves at once, whatever the count, as a request marked aborted to the read-out unit,
  which completes it ``ABORTED`` (Front end chapter, Aborts of XOR waiters). An accumulate with ``clear`` also waits (its ring waits) until
  the context's count is zero, so it is presented only at count zero and never holds the
  port. The waits are those of a die credit: the head stays in the prefetch buffer, the
  arbiter's grant is cancelled without a count, the ring is passed over until the
  condition clears; other rings and other contexts go on. A waiter is charged to its
  ring's bucket when it is consumed (a parity program to the program bucket, a read-out to
  the read bucket, its sectors times the sector size); a read-out completes in the read
  class.
* Accumulates on reads and accumulate-only reads (built): the DMA's delivery path
  copies each delivered sector's data words into stream 1 (all ones for an erased sector);
  an accumulate-only read skips the AXI write and frees the slot once the stream took the
  last word. The recovery engine marks the final sector of the accumulate (every other
  selected sector delivered: its words carry ``last`` on the final word). The DMA poisons
  the context of an accumulating delivery that ends in error (abort, write error), with
  ``cancel`` when it was the final sector and its last word did not reach the stream.
* Outcomes (built: the recovery engine's completion, ``pout_i``): every accumulate (read or
  program) is registered with ``outc`` and sends one outcome at its completion: ``done``;
  ``cancel`` when it ended without its final word (a read without its final sector's
  delivery, a program the DMA never fetched); a poison when its status is not ``OK``. The
  DMA's own poisons (a failed delivery or fetch) come earlier and are redundant with it,
  but they set the flag as soon as the failure is known. The outcome
  port takes one per cycle beside the DMA's poison port, so nothing queues the recovery
  engine's outcomes (the earlier 16-entry poison queue is gone).
* Accumulates on programs (built: ``idn_dma_prog_xstr``): the program issuer loads the
  command's XOR control with the scatter list; each sector of an accumulating program takes
  one sector of stream-0 credit before its first AXI read is issued (words of pieces not
  issued return at once). Every word the landing path writes into the slot is copied, one
  cycle later, into the stream FIFO (context, dense sector index, word index); the
  program's final word (its words are counted per program entry against sectors times
  words) carries ``last`` when the program is not in error. The stream FIFO holds eight
  sectors (the boot configuration's eight sector entries, too), not two: a program sector
  holds its credit over the AXI read latency, and two sectors would bound an accumulating
  program fetch to about two sectors per read round trip, below the 24 B per cycle of the
  program acceptance figure; eight sectors carry 58 B per cycle at 100 cycles of latency.
  *Decision (the specification names a poison with* ``cancel`` *here):* a program that ends
  in error without its final word (an AXI error or an abort before it) is held from
  retiring until it has sent a poison without ``cancel`` and then pushed one zero word with
  ``last`` behind its other words. XOR with zero changes nothing, and the count of the
  context falls only when that word is written to the context RAM, so every word of the
  failed accumulate is in the RAM before a waiter or a clear can see the word count at zero;
  a ``cancel`` could overtake words still in the two FIFOs and let a clear of the next stripe
  take them. An accumulating program that the DMA never fetched (cut while queued, by an
  abort) is cancelled by the recovery engine's outcome at its completion (with its poison):
  it saw neither ``PROG_READY`` nor ``DRAINED`` of the tag.
* Parity program (built: ``idn_dma_prog_xfill``): when the program issuer reaches a parity
  program (its slots are reserved since the scheduler sent the fetch), it sends the context
  read (``xrd``, through ``idn_xor_rdsel`` onto the front end's read request port, shared
  with the read-out unit; the read-out beats go back to the requester in the order the
  reads were taken) once the previous fill has ended, then walks the program's sectors as
  for a host fetch (sector entry, chain slot, encode job) but issues no AXI read: each
  started sector waits until the fill has written its words. The fill takes the read-out
  beats through a two-entry FIFO (so the engine sees a registered ready); a beat of a
  selected sector goes into the landing path as a read beat of that sector's entry (the AXI
  read data and the fill beats alternate there when both wait), a beat of an unselected
  sector is dropped. When its words have landed, the sector's encode job follows as after a
  host fetch and data-ready is raised after the last encode. A poisoned beat puts the
  program in error: it issues nothing more, frees its chain and reports
  ``IDN_DEV_XOR_POISON`` (in the place of ``AXI_ERR``) and ``DRAINED``; the scheduler cuts it
  and the recovery engine completes it with ``XOR_POISONED`` once ``DRAINED`` and the cut
  have arrived, as an AXI error on a fetch, with no NAND operation. A parity program aborted
  during its fill writes the sector being filled, then stops; the fill drops the rest of
  the read-out, which always runs to its last beat. A parity program already in error when
  the issuer reaches it (aborted, or cut) sends no context read (or withdraws one not yet
  presented; one presented is held until taken and its beats dropped): it reads nothing,
  completes ``ABORTED`` and the front end unlocks its context at its completion request.
* Timing of the program side at 400 MHz: the engine's read-out FIFO sees the fill's
  two-entry input FIFO, whose ready is its count (no path from the landing path's ready
  into the context RAM's read issue); the landing input's choice between an AXI beat and a
  fill beat is a compare of registered fields (the head's sector against the issuer's, its
  mask bit) and the landing FIFO's count; a stream-0 word is registered after the slot
  write and pushed into the stream FIFO (two-port RAM wrapper) the next cycle, and the engine
  sees that FIFO's registered output and gives a ready from its own FIFO's count.
* XOR read-out (built: ``idn_xor_rdo``): the read-out unit takes the front end's read-out
  request, looks up the scatter list by tag, sends the read request, then takes the
  read-out stream: an unselected sector's words are dropped, the ``k``-th selected sector
  goes to host offset ``k * S`` through the scatter list, one AXI write per segment piece
  on its own write client (the stream held while a piece's request waits); it requests
  the completion after the last write response: ``OK``, ``AXI_ERR`` after an error
  response, or ``XOR_POISONED`` on a poisoned beat with nothing written. An abort of the
  read-out's tag from its take until the completion request (or a request the front end
  marked aborted) completes it ``ABORTED``: before its read request is presented it sends
  none; after it, the stream is taken to its last beat and dropped, a piece already
  requested is written whole and its responses awaited. A request marked aborted (a parity
  program or read-out aborted in its aside slot) is only completed. The tag table's
  lookup port and the front end's completion port are shared with the DMA and the
  recovery engine (``idn_xor_share``: round robin, grants held until taken, lookup
  responses routed by a FIFO of requester indices). One read-out runs at a time.

Deadlock argument
~~~~~~~~~~~~~~~~~

The engine's read-out sweep owns both banks and holds every stream word from its start to
its last word read; it advances only while its consumer takes words. So no consumer of the
read-out may wait, directly or through a shared resource, on a stream word.

* Stream producers never stall mid-transfer. Each stream producer in the DMA (the delivery
  path for stream 1, the program fetch for stream 0) feeds its stream through a FIFO of
  sectors of words (two for stream 1; eight for stream 0, whose credit is held over the AXI
  read latency) and takes one sector's credit of it before it starts that sector (before
  the AXI write burst of a delivery or the AXI read of a program sector is issued). A
  sector once started is never held by the engine: its words wait in the FIFO. A producer
  that waits for credit waits at a sector boundary, holding no AXI burst, no W channel and
  no buffer port, so the AXI master, the buffer and every other client go on. The design
  that this rules out is a delivery pipeline that is mid-sector on an accumulating read
  (stalled on stream 1) while the read-out's words must go through the same pipeline or
  the same W channel behind it.
* The read-out consumers are the read-out unit (its own AXI write client; the scatter list
  lookup is always ready) and the parity fill (buffer writes of slots already reserved).
  Neither waits on the streams, the front end's dispatch or a buffer reservation. The fill's
  beats share the program landing path with the AXI read data, which never waits on the
  streams (its words are credited); a fill beat waits only for the issuer to start its
  sector (a free sector entry, freed when an earlier sector's encode job is taken, and the
  next slot of the chain from the buffer manager), and the issuer takes no stream credit
  while it fills. The AXI
  master sends write data in write-request order across its clients, so the read-out
  unit's beats may wait behind the DMA's; those never wait on the engine (previous
  point). The read-out unit presents its first write request only after the engine took
  its read request, so none of its bursts waits on a sweep that has not started; its write
  requests wait only for the master's write IDs, which return with write responses.
* A parity program reads the context only once its slots are reserved (the read request is
  sent by the DMA's program path when it takes the program's fetch), so the sweep never
  waits on a buffer reservation: a program that waits for slots never blocks the
  accumulates that free other slots.
* The per-context wait ends: the counts count accumulates registered before the waiter was
  consumed; each is a dispatched command that ends (last word, or cancel) and completes
  (its outcome) without the waiter, which holds no die credit, slot or port meanwhile. A
  lock ends at the waiter's read or at its completion, which needs nothing of the context's
  later accumulates. Later accumulates of the context wait in the front end, not in a die queue or the
  buffer, so they hold nothing an earlier accumulate needs; a parity program reaches a die
  queue only after count zero, never ahead of an earlier accumulate.
* The command port: an accumulate without ``clear`` is taken at once; one with ``clear`` and
  a read request wait only for the running sweep (whose consumer is independent, above) and
  a count already zero that only accumulates of that context could raise, and those are
  held by the lock. A presented command stays presented until taken; the front end's
  dispatch waits meanwhile (at most one sweep, ``CW`` cycles or its consumer's
  back-pressure).

Throughput: a read or program without XOR control takes the dispatch path of release 1 (no
added cycle: the aside slots and the lock act only on XOR commands; a slot's release takes
one idle dispatch cycle); an accumulate adds the engine's handshake (one cycle when ready)
to its dispatch. With XOR the engine moves one word per cycle over both streams.

Built in this version
~~~~~~~~~~~~~~~~~~~~~

Built, with their tests:

* the unit and its bench;
* the front end's part: byte 15 checked by the invalid rules, the XOR read-out opcode
  decoded, accumulates registered on the engine's command port at dispatch, the aside slots
  and the per-context wait, the lock of later accumulates, the XOR control in the tag
  table's scatter list entry, the read request port merged onto the command port, the
  read-out request port (``fe_xor``); aborts of waiters in their aside slot and the unlock of
  a context at its waiter's completion request (``fe_xor_abort``);
* the DMA's stream 1 producer: the sector-credit FIFO (``idn_dma_dlv_xstr``), accumulating
  and accumulate-only deliveries, the poison of an accumulating entry that ends in error
  (``dma_xor``, ``dma_xor_err``);
* the recovery engine's final-sector mark and the outcome of every accumulate at its
  completion, with its poison and cancel (``rec_xor``); the engine's outcome count and its
  wait (``xor_outcome``);
* the DMA's stream 0 producer (``idn_dma_prog_xstr``: the eight-sector stream FIFO and its
  credits, the copy of accumulating programs' words, the final word's ``last``, the poison
  and end word of a failed accumulate) and the parity fill (``idn_dma_prog_xfill``: context
  read, read-out beats into the parity program's slots, the poisoned context ending the
  program with ``IDN_DEV_XOR_POISON``; no context read for a parity program already in
  error); the recovery engine's completion of such a program with ``XOR_POISONED`` and its
  cancel of an accumulating program the DMA never fetched;
  ``idn_xor_rdsel``, which shares the engine's context reads between the read-out unit and
  the fill. No unit bench covers these: they are tested at the top only (below);
* the read-out unit ``idn_xor_rdo`` (``xor_rdo``: random masks and scatter lists,
  back-pressure on every port, poisoned contexts, write errors; ``xor_rdo_abort``: the same
  with requests marked aborted, aborts of the tag at random cycles and aborts of other
  tags);
* ``XOR_CTX[c]`` and ``IRQ_STATUS.XOR_POISON`` in the register file (no unit bench: the
  register file is tested at the top);
* the top level in both configurations: the engine (``idn_xor``, datacenter four contexts,
  boot one), its command port on the front end (``XPRG`` on: programs with XOR control are
  served), streams 0 and 1 from the DMA, the DMA's poisons on ``poison_i`` and the recovery
  engine's outcomes on ``pout_i`` (two ports, each taken in its cycle: no queue; the
  earlier merge with its 16-entry queue is removed from the sources), the abort
  pulse on the read-out unit, the read-out unit on a third AXI write client with
  ``idn_xor_share``, the status on the register file.

Measured by the unit tests of this version (``bash dv/scripts/run_tests.sh`` on their
``dv/tests.txt`` lines): ``fe_xor_dc`` 217 accumulates registered, 63 parity programs and 79
read-outs released, 142 context reads, 88 ordering holds (``fe_xor_boot``: 158, 45, 44, 89,
79); ``fe_xor_abort_dc`` 11 waiters aborted in their aside slot, 21 parity programs
completed without a read, 32 unlocks at a completion request (``fe_xor_abort_boot``: 53, 6,
59); ``xor_rdo_abort_dc`` 16 requests marked aborted, 10 aborts applied after the take, 2
after the completion request (not applied), 20 aborts of other tags, 633,856 host bytes
checked (``xor_rdo_abort_boot``: 14, 14, 2, 16, 71,168); ``xor_outcome_dc`` and
``xor_outcome_boot`` pass; ``dma_xor_dc`` 3,296 stream words, 13 final sectors, 51 accumulate-only deliveries
(``dma_xor_boot``: 3,767, 17, 26); ``dma_xor_err_dc`` 56 poisons, 2 with ``cancel``
(``dma_xor_err_boot``: 36, 3); ``xor_rdo_dc`` 60 read-outs, 11 poisoned, 27 with a write
error, 928,768 host bytes checked (``xor_rdo_boot``: 60, 15, 7, 114,176).

Throughput without XOR control: ``top_acc_read_dc`` 28.00 bytes per cycle steady and
26.29 over the run, ``top_acc_prog_dc`` 24.83 over the run and 24.54 steady, the release-1
figures (one datacenter build of the top bench with the engine in it, also running
``top_smoke_dc``, ``top_axi_wr_slverr_dc``, ``top_abort_dc``, ``top_reset_traffic_dc`` and
``top_regs_ctl_dc``, all passing). With the program side built (one datacenter build of the
top bench running the 24 tests below), ``top_acc_prog_dc`` takes 28.32 bytes per cycle from
AXI over the run and 28.10 in the steady window (target 24).

Throughput with XOR control (the version before the abort rule; this version's run is below):
``top_xor_tput_prog_dc`` (the program acceptance setup with
every program accumulating into the four contexts, then the four contexts read out and
checked against the model, 131,072 host bytes) takes 28.28 bytes per cycle from AXI over
the run and 28.08 in the steady window (target 24 for both; at most 14 reads outstanding);
``top_xor_tput_read_dc`` measures the read figure (README, measured results).

Top-level tests of the XOR paths on the version before the abort rule was built (``bash
dv/scripts/run_tests.sh`` on their lines of ``dv/tests.txt``; this version's runs are under
Results of this version, below): in the boot configuration every ``top_xor_*_boot`` test passes, among them
the seven that need accumulating programs and parity programs: ``top_xor_parity_boot`` (two
stripes, two read-outs equal to the XOR of the host data, 64 sectors checked on flash),
``top_xor_parity_wait_boot`` (303 ``XOR_CTX`` samples, the count at most 3, its limit),
``top_xor_poison_unc_boot``, ``top_xor_poison_axi_boot`` and ``top_xor_poison_abort_boot``
(the parity program of the poisoned context completes ``XOR_POISONED`` with its page left
erased; the clean stripe after it is equal bit for bit), ``top_xor_random_boot`` (8 program
stripes, 2 read stripes, 2 rebuilds, 3 poison causes, 62 completions) and
``top_xor_stripe_all_boot`` (a stripe written by accumulating programs and a parity
program, one page rebuilt from the three survivors bit for bit); with them all 73 boot
top-level lines of ``dv/tests.txt`` and ``dv/tests_long.txt`` were run: 72 pass and the
listed known issue ``top_random_m1_boot`` fails as listed. In the datacenter configuration
(one build, one list) every ``top_xor_*_dc`` line of ``dv/tests.txt`` passes, among them
``top_xor_parity_dc`` (eight stripes, eight read-outs, 2,048 sectors checked on flash),
``top_xor_parity_wait_dc`` (362 ``XOR_CTX`` samples, the count at most 7, its limit),
``top_xor_poison_unc_dc``, ``top_xor_poison_axi_dc``, ``top_xor_poison_abort_dc``,
``top_xor_random_dc`` (15 program stripes, 12 read stripes, 5 rebuilds, 130 completions) and
``top_xor_stripe_all_dc`` (one page rebuilt bit for bit); with them ``top_smoke_dc``,
``top_acc_prog_dc``, ``top_xor_tput_prog_dc``, ``top_xor_tput_read_dc`` (28.06 bytes per
cycle steady, 25.72 over the run, unchanged) and its ``_state`` variant (``dv/tests_long.txt``)
pass: 24 tests, all passing. Not run on this version: the other datacenter top-level tests
and ``make test-long`` lines, synthesis and layout of the new modules.

Aborts of XOR programs at the top (test plan, XOR parity), as measured on the version before
the abort rule of this chapter (Errors, aborts and poison) was built: ``top_xor_abort_acc``
and ``top_xor_abort_par`` passed in both configurations with a parity program aborted in
its aside slot completing ``OK`` (the abort then applied to no command output by the front
end). With the rule built that parity program completes ``ABORTED``, its context left as it
was, so the version of ``top_xor_abort_par_boot`` and ``top_xor_abort_par_dc`` that expects
``OK`` for it fails on that one completion (Results of this version, below); that expectation
is the earlier behaviour, not the specification's.

Results of this version (aborts, outcomes and poison)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run on this version (``bash dv/scripts/run_tests.sh`` with 2 jobs on the lines named, one
list): the unit tests ``xor_*`` (24, both configurations, with ``xor_outcome`` and
``xor_rdo_abort``), ``rec_*`` (28, with the outcomes of ``rec_xor``) pass; in an earlier run
of this version's front end and DMA, every ``fe_*`` test but the bucket benches (26, with
``fe_xor_abort``) and every ``dma_*`` test of ``dv/tests.txt`` (26) pass. On one boot build of
the top bench, 20 of the 21 ``top_xor_*_boot`` lines of ``dv/tests.txt`` pass, among them
``top_xor_abort_acc_boot``, ``top_xor_poison_unc_boot``, ``top_xor_poison_axi_boot``,
``top_xor_poison_abort_boot`` (and their ``_ro`` and ``_state`` variants), ``top_xor_parity_boot``,
``top_xor_parity_wait_boot``, ``top_xor_random_boot`` and ``top_xor_stripe_all_boot``;
``top_xor_abort_par_boot`` (the version of the test on this branch) fails on one completion
only: its parity program aborted in the aside slot completes ``ABORTED``, where that version
expects the earlier ``OK`` (above); a later version of the test, written from the rule,
expects ``ABORTED`` and was not run here. Not run
on this version: the datacenter top-level tests (the build of the datacenter top bench was
stopped unfinished after 50 minutes of wall-clock time, on a machine loaded far beyond its
cores; no datacenter figure of this section is of this version), the top-level tests that
are written from this chapter's rule in parallel with it, synthesis and layout.

Results of the stream-1 ordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run on the version with the ordering of a failed read's cancel (``bash
dv/scripts/run_tests.sh`` on the lines named, at most 2 jobs): every ``xor_*`` (26, with
``xor_s1_cancel_dc`` and ``xor_s1_cancel_boot``), ``dma_*`` (37) and ``rec_*`` (26) line of
``dv/tests.txt`` passes; ``dma_xor_err`` (120 reads) streams 12,544 words with 97 poisons, 2
with ``cancel`` (datacenter) and 9,536, 87, 13 (boot); ``dma_xor`` 3,152 stream words, 14
final sectors, 101 accumulate-only deliveries (datacenter) and 3,776, 18, 26 (boot). On one
boot build of the top bench all 31 ``top_xor_*_boot`` lines pass, among them
``top_xor_clear_race_boot`` (32 rounds, 32 read-outs) and ``top_xor_clear_race_unc_boot``
(7 rounds, each a member read ending ``UNCORR`` before its final sector with the next
stripe's clear posted at once, 7 read-outs equal to the XOR of the host data).

The unit test makes the race: with the engine's cancel hold removed from a copy of the RTL,
``xor_s1_cancel`` fails in both configurations on ``a_no_sweep_held1``, and with that
assertion also removed, on the next stripe's read-out (a word of the cancelled read in the
new stripe). The top-level variant does not make it: on the version before the fix (RTL of
the previous merge, the same bench) both ``top_xor_clear_race_boot`` and
``top_xor_clear_race_unc_boot`` pass, as the read's words have left the stream FIFOs long
before its completion (after its write responses) in these rounds; the variant stays as the
directed end-to-end check. No bench makes the DMA half of the race (a completion while the
DMA's stream FIFO still holds the read's words): the DMA's retire wait is checked by its
assertions and the ``dma_*`` runs only. Not run on this version: the datacenter top-level
tests, synthesis and layout.

Open in this version
~~~~~~~~~~~~~~~~~~~~

* A read that ends without its final sector (uncorrectable, aborted, timed out, an AXI
  error before it) ends its words with a ``cancel`` on a poison port. That cancel could
  overtake words of its delivered sectors still in the DMA's stream-1 FIFO or the engine's
  input FIFO, and a clear of the next stripe taken in that window would let them land in
  the new stripe. Fixed in this version by ordering (Poison and outcome, above; DMA chapter,
  XOR stream 1): the DMA retires a delivery only after its stream words left its FIFO, and
  the engine holds a cancel while its context has a stream-1 word in the engine. The
  timing of the added paths (the held-cancel subtract into the word count, the per-entry
  counts of the DMA's stream FIFO) is argued, not synthesized in this version.
* The DMA poisons an accumulating delivery that ends in error even when none of its words
  reached the stream; with every accumulate that completes other than ``OK`` poisoning, this
  changes nothing.
* ``ORDERED`` (every poison with a pending outcome, none in a clear's cycle) is checked at
  the top only; the unit bench clears it, since its tests poison freely.
* The abort tag compare of the aside slots and the registered zero flag of the engine's
  counts are argued for 400 MHz above, not synthesized in this version.
* The earlier poison merge is removed from the sources; the lint harness of the engine
  names the engine's current ports (with ``pout_i``) and the read-out unit's abort port.

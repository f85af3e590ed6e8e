PHY adapter
===========

One PHY adapter (``idn_phy``) per channel sits between the channel sequencer and the NAND
PHY interface of the interface chapter. It registers the sequencer's bus cycle onto the
interface, synchronizes R/B#, and holds the receive path (die data towards the buffer) and
the transmit path (buffer towards the die), with the channel's buffer client port and the
decode job output.

Structure
---------

=================  ======================================================================
Module             Function
=================  ======================================================================
``idn_phy``        output and input registers, DQS gate, R/B# synchronizer, receive
                   descriptor queue, buffer port, DQ-busy level
``idn_phy_rx``     request tags, credited receive FIFO, zero count, descrambler, word
                   packing, decode jobs, abort cut and abort list
``idn_phy_tx``     program sector descriptors, buffer reads, word staging, unpacking,
                   scrambler, transmit FIFO
``idn_phy_scr``    keystream of one PHY cycle (flattened LFSR step matrices)
=================  ======================================================================

Pins
----

The bus cycle of the sequencer is registered: CE# per die (one low at most), CLE, ALE,
``we[B]`` and ``re[B]``, DQ (held between write beats), ``dq_oe`` with any write beat,
``dqs_oe`` with data-in beats. ``dqs_gate`` is high while any data-out request is in
flight: from the cycle its first request is on the pins until the cycle after its last byte
has been registered back. Returned bytes are registered once (accepted only inside the
gate). ``rb_n`` passes through ``idn_sync`` (two flops, reset value ready); the sequencer
waits ``T_WB`` plus 4 cycles after a command before it trusts the synchronized level.
``dq_busy_o`` is the registered OR of all ``we`` and ``re`` beats, aligned with the pins.

Receive path
------------

Every data-out cycle pushes a request tag (destination sequencer or buffer, first and last
cycle of a sector area) into a FIFO of ``IDN_PHY_LAT_MAX + 4`` entries; each returned
cycle pops one. The PHY returns the bytes of a request cycle together, ``L`` cycles later,
in the beat positions requested (beats 0.. contiguous; asserted). Status, ID and feature
bytes go straight to the sequencer; sector bytes enter the receive FIFO.

Credit scheme: the receive FIFO (``idn_fifo``, 16 entries of one cycle) is the credited
queue. The sequencer's counter starts at 16 and spends one credit per data-out cycle to the
buffer; the adapter returns one credit per entry popped. Bytes in flight (up to
``IDN_PHY_LAT_MAX`` cycles of PHY latency plus the two registers) therefore always have
room. 16 entries cover the credit loop (request, pins, PHY, input register, FIFO, pop,
credit: at most 13 cycles), so a stream runs at ``PHY_BEATS`` bytes per cycle.

Per entry popped, in one cycle:

* the descriptor of the sector is taken on its first cycle (slot, tag, sector, t, expected
  address tag, seed, descramble flag; queued by the sequencer when it issued the sector's
  first request, four entries, never full: at most two sectors lie between request and
  processing);
* zero bits of the raw bytes (before descrambling) are counted by a balanced popcount tree
  (8 x ``PHY_BEATS`` inputs) and added to the sector's 14-bit count;
* the bytes are XORed with the keystream (LFSR state reloaded with the seed on the first
  cycle), unless the sector is raw or ``CTRL.SCR_EN`` is clear;
* the group of ``PHY_BEATS`` bytes is placed at the next group of the buffer word (a
  sector area starts at word 0, group 0, so groups never straddle words); the area's last
  group carries its remaining bytes and zero padding.

A completed word (or the area's last) goes to a two-entry word queue with its slot and word
index; the area's last word carries the decode job (``zero_cnt``, ``atag``, ``ch = CH``).
It is loaded into the buffer request register only while the four-entry decode job queue
has a free entry beyond the one kept for a job word already in that register, and the job
is queued when the buffer accepts that word: the codeword has landed. So every job word in
the register has an entry of its own, also when job words follow back to back (the
single-word writes of dropped jobs below) and one is offered in the cycle the register's
job word is accepted.

Abort: every selected sector of a read gets exactly one decode job, so that the codec
returns one result per sector and the recovery engine frees every slot of an aborted read
(``idn_dec_job_t.drop``: the codec reports the job ``DROPPED`` without decoding it). The
sequencer's cut pulse counts a cut sector (a two-bit count, one per plane at most); the
sector still open when the next sector's first cycle reaches the head of the FIFO, or,
with a cut counted, when nothing is in flight or queued, is the cut one: it is closed by one
more word (its partial word, at the next word index) carrying a dropped job, which is
queued when the buffer accepts that word, after every earlier word of the sector. A sector
whose data output the sequencer discarded (its plane cut) arrives as a drop descriptor
(``idn_chan_rxd_t.drop``) in a two-entry queue of its own, beside the receive descriptors:
it gets a dropped job on a write of word 0 of its slot (the slot is reserved by the aborted
read and holds nothing else), taken when the receive FIFO and the closing word have no
word. A word presented and not taken is presented again, so the word output keeps the
valid/ready rule. Abort list: the last four aborted tags are remembered until an operation
with that tag is accepted by the channel; a decode job of a listed tag is marked dropped as
it enters the job queue (if a fifth abort pushed the tag out, the job is decoded as usual
and its result frees the slot all the same).

Transmit path
-------------

Program sector descriptors (a fill flag, a change write column flag with the area's column,
slot, seed, scramble flag, area bytes, last area of the plane) enter a four-entry queue: one
per selected sector, or, with the change write column entry disabled, one per position from
the first to the last selected sector of the plane (unselected positions as fills). For an area from a slot, ``ceil(A(t) / word bytes)``
buffer reads are issued, each only when the word staging FIFO (2 words datacenter, 4 boot)
has room for its fixed-latency response counting the reads in flight; a fill position issues
no read (its descriptor carries slot 0, and the sequencer holds every descriptor stable
until taken). The unpacker takes one group of ``PHY_BEATS`` bytes per cycle from the staged word,
the area's last group with only its remaining bytes, XORs the keystream (seeded at the area
start) and pushes the group into the eight-entry transmit FIFO; fill bytes are FFh and not
scrambled. The first group of an area that follows a hole carries the change write column
flag and the area's column, so the sequencer issues 85h col col before it. The sequencer
drains the FIFO with data-in cycles (``we`` = the group's byte enables) until the plane's
last group.

Slot read reports: each buffer read pushes a tag (slot, last word of the area) into a tag
FIFO of the staging depth, popped by its response (responses return in order, at most the
staging depth in flight). The response of an area's last word pulses ``txr_valid_o`` (and ``txr_slot_o``)
with the slot: the area is then in the adapter, which reads no slot twice, and the
sequencer frees the slot (sequencer chapter, Program slot frees). Fill positions issue no
read and give no report.

Scrambler
---------

Fibonacci LFSR ``x^32 + x^22 + x^2 + x + 1``, ``out = s[31]``,
``s <= {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]}``, one step per bit, bit 7 of each byte first.
The first 32 output bits of a state are the state itself from bit 31 down, so keystream
byte ``j`` of a cycle is the top byte of the state ``8j`` steps later, and the next state is
the state ``8 * PHY_BEATS`` steps later. Each of these is a constant 32 x 32 matrix
(``idn_chan_scr_pow``, computed at elaboration) applied as one XOR per output bit: the
depth is that of the widest row, not of 32 chained steps. The seed is
``idn_scr_seed(global die, block, page, sector index)`` at each area start.

Buffer port
-----------

One registered request, loaded when empty or being accepted, held until ready: receive
words first (they hold receive credits), then transmit reads. Read responses return at the
buffer's fixed latency into the staging FIFO.

Assertions
----------

Request tag room; every return requested; returned beats contiguous; receive FIFO room on
every push (credits); sector framing (first cycle only with no open sector); decode job
room on every push, and the jobs queued plus a job word in the buffer request never above
the queue's four entries; handshake stability of descriptors, decode jobs, buffer requests,
receive words, transmit reads and the transmit FIFO output; staging room on every response, no
unrequested response, read tags room and one per read in flight, grants only on requests,
non-empty areas; ``we`` and ``re`` never
together, CLE and ALE never together, at most one CE# low, returns only inside the DQS
gate. Configuration checks at elaboration (``$fatal`` in if-generate blocks): legal
configuration, PHY request type width, receive FIFO depth covering the PHY latency.

Front end
=========

``idn_fe`` takes descriptors from the four submission rings, validates them, sends valid
commands to the die scheduler, keeps the tag table and writes completions to the four
completion rings. Submodules: ``idn_fe_fetch`` (ring fetch and prefetch buffer),
``idn_fe_disp`` with ``idn_fe_check`` (dispatch and validation), ``idn_fe_cred`` (die
credits and the copyback credit hold), ``idn_fe_bkt`` (the bandwidth regulators' token
buckets) and ``idn_fe_xor`` (XOR aside slots, context locks and the XOR engine's command
port), ``idn_fe_tags`` (tag table)
and ``idn_fe_cpl`` with ``idn_fe_cpl_store`` (completion writer and its store). Besides the
ports of the interface chapter it takes ``ctl_i`` for the page bits of ``ADDR_FMT``.

Ring fetch and prefetch
-----------------------

Per submission ring: the head (next entry to fetch; ``SQ_HEAD``), a stopped flag and a
prefetch buffer of ``PREFETCH`` descriptors. The buffers sit in one two-port RAM of
``NUM_SQ * PREFETCH * 512 / AXI_DW`` words of ``AXI_DW`` bits (32 x 512 datacenter,
128 x 64 boot); a descriptor is one word at 512 bits and eight at 64 bits. Each ring has its
own buffer, so a ring whose head waits for a die never takes buffer space from the others.

A ring may fetch when ``fetch_en_i`` is high, its size is 1..16, it is not stopped, it has
entries (``tail != head``), no fetch of it is in flight and its buffer has room. The fetch
address (``base + 64 * head``), the entries present, the entries to the ring end and the
buffer space are registered per ring every cycle, so the arbiter sees only small clamped
counts; a ring is not eligible in the cycle after its head moved. The weighted round-robin
arbiter (``idn_wrr_arb``, ``SQ_WEIGHT`` fetches per turn) picks one ring; the burst is
``min(entries, buffer space, entries to the ring end, descriptors to the next 4 KiB
boundary)``, at most ``PREFETCH``, so a burst never wraps the ring and never crosses 4 KiB.
A ring of ``2^n`` entries holds at most ``2^n - 1`` descriptors (``tail + 1 == head`` is
full), so a burst of ``PREFETCH`` descriptors needs a ring of more than ``PREFETCH`` entries.
The read context carries the ring and the first reserved slot; each beat lands in its slot
by the beat index. The request's last beat commits the burst: the head advances and the
descriptors become available to dispatch. An error beat marks the burst; at its last beat
the ring stops (``sq_stopped``), the reserved slots are returned, the head stays on the
burst's first entry and an SQ fetch error event names the ring and that index.
``sq_restart`` clears the stop; the ring then fetches the same entries again, so no
descriptor is lost or duplicated. A disabled ring (size 0) with nothing in flight returns
its head to 0.

Dispatch and validation
-----------------------

The dispatch unit takes one descriptor at a time: select (weighted round robin,
``SQ_WEIGHT`` descriptors per turn, among rings with a landed descriptor, a free invalid
completion slot and no unresolved wait), read the ``512 / AXI_DW`` words, two validation
stages, act. A turn counts descriptors consumed (issued, completed as invalid, or reported
as a busy tag): the arbiter's grant is locked from the selection through the check and
cancelled without a count when the descriptor waits for a die credit or a closing tag, so a
ring whose new head finds its die queue full loses no share for the attempt. That is
``BPD + 4`` cycles from the selection to the action and ``BPD + 5`` from one selection to
the next (6 at 512 bits, 13 at 64 bits), against a command rate of the order of one per
hundred cycles at the specified workloads.
Since fetches are bounded by each ring's buffer space and buffers drain only through
dispatch, the dispatch weights set the ring shares when the block is busy (measured below).
Dispatch does not wait for a ring whose fetch is still in flight: while only some rings have
landed descriptors, those are served (a ring may take another turn before a ring whose data
has not landed), and the shares follow the weights once every ring holds landed
descriptors.

Stage 1 checks every rule of the descriptor section: opcode defined, tag below ``NUM_TAGS``
(a tag out of range is a field out of range), die below the die count, reserved bits (flags
[3:1], plane mask [7:2], retry control [6:4], first retry entry [7:4]), a plane mask naming
only existing planes and not zero for read, program, erase, raw read, raw program and
copyback; for read, program, raw operations and copyback ``t`` in ``T_MIN..T_MAX``, a sector
mask not zero and inside the selected planes and ``SPP``, the page inside ``ADDR_FMT.PB``
page bits; for read, program and raw operations every segment up to the first zero length at
most 64 units; byte 15 by the XOR control rules (zero on erase, reset, read status, raw
read, raw program and copyback; on a read, a program and an XOR read-out no
reserved bit, no ``xop`` 3, a context below the block's ``XCTX`` contexts when the byte is
not zero or the opcode is the read-out, ``clear`` only with an accumulate and not on a parity
program, neither ``xop`` nor ``clear`` on a read-out); an XOR read-out gets the plane and
sector checks of a read and its scatter list check, not the die, ``t`` or page checks.
Accumulate-only reads and parity programs get no scatter list checks. A copyback (opcode 12)
gets the source checks of a read, no scatter list check, and the destination checks of the
descriptor section on ``idn_cb_dst_t`` (bytes 16..23): destination die below the die count,
destination ``t`` in ``T_MIN..T_MAX``, destination page inside the page bits, bytes 17 and
23 zero, and bytes 24..63 zero; source and destination are compared only for a copyback
onto its own source page (destination die, block and page equal to the source's), which is
invalid (the scheduler would order the program behind the read of its own block while the
read's data waits for the program; the compare is registered on its own in stage 1 and
joins the result in stage 2). Its command has
kind ``IDN_NOP_COPYBACK`` and the destination in ``dst_die``, ``dst_block``, ``dst_page`` and
``dst_t`` (zero for every other kind). Raw operations get the
``t`` and sector checks too: their sector stride ``A(t)`` rounded to 64 bytes depends on
``t``. It also counts the selected sectors and the scatter list length (64-byte units). Stage
2 compares the list length with ``sectors * stride`` (``S`` for ECC operations); it passes
every command without a list (accumulate-only read, parity program, copyback).

Action, in this order:

1. Tag busy and its completion write already issued: the ring waits for the tag (firmware
   may read a completion before the block has its write response and reuse the tag at
   once); nothing is reported.
2. Tag busy otherwise: the descriptor is consumed, a ``TAG_BUSY`` error event names ring,
   ring index and tag; no completion.
3. Invalid: the descriptor is consumed and an ``INVALID`` completion (all other fields zero)
   goes to the completion writer's slot of that ring; a tag in range is marked busy until
   that completion's write response.
4. Valid, its regulator bucket below zero (Bandwidth regulators, below): the ring waits
   with its head in the buffer until the bucket's eligible flag is set again; other rings
   go on.
5. Valid, the credits it needs not there (one of its die; a copyback one of its source and
   one of its destination die, or two of the die when they are one; under the credit hold,
   below, only credits beyond the holder's need, and none of a held die for a ring that has
   had its share of the round): the ring waits with its head in the buffer until they are;
   other rings go on (head-of-line per ring).
6. Valid: its credits taken (a copyback's both in this cycle), the command's bucket
   charged, ``cmd_o`` pulses, the tag table entry is written, consumed.

The credit decision is registered in the first cycle of ``S_ACT`` from registered per-die
flags and used in the action cycle: no credit is taken in between (takes happen only in an
action or in ``S_IDLE``), so it can only miss the returns of one cycle, and it adds no logic
to the action's path.

XOR control (the XOR engine chapter, Integration, gives the ordering and the reasons). The
parameter ``XCTX`` is the block's XOR contexts (``idn_xor_ctxs`` by default; 0: every XOR
operation is invalid); with ``XPRG`` off a program with a non-zero XOR control byte is
invalid, with ``XRO`` off an XOR read-out is (the top level of this version builds ``XPRG``
off and ``XRO`` on). Between actions 4 and 5:

* an accumulate (read with ``xop`` 1 or 2, program with ``xop`` 1) whose context is locked, or
  with ``clear`` whose context count (``xst_i[c].cnt_zero``) is not zero, makes its ring wait
  like a die credit wait until the condition clears;
* a parity program or XOR read-out whose context is locked makes its ring wait; otherwise it
  is consumed into its context's aside slot (tag table entry written, bucket charged, no
  die credit taken) and the context is locked;
* an accumulate that issues first presents ``IDN_XOR_ACC`` on ``xcmd_o`` (state ``S_XACC``)
  and issues in the cycle the engine takes it.

In ``S_IDLE`` an aside slot whose context count is zero leaves before any ring is selected
(lowest context first): a parity program to ``cmd_o`` with a die credit, a read-out into the
``xro_o`` request register. A reader's read request (``xrd``) goes to ``xcmd_o`` as
``IDN_XOR_READOUT`` (a presented command stays until taken) and unlocks the context when the
engine takes it. Every accumulate is registered with ``outc`` set: its count in the engine
falls only when the recovery engine sends its outcome at its completion. The XOR control is
stored with the scatter list (``idn_sgl_t.xctl``).

Aborts of XOR waiters (``abort_valid_i``, ``abort_tag_i``). A command in an aside slot is the
front end's alone (it has not reached the scheduler, the recovery engine or the DMA), so the
front end applies an abort of its tag: in the cycle of the abort the slot does not leave (a
parity program released in that cycle would reach the scheduler one cycle later and miss
the abort), and from the next cycle on it leaves at once, whatever the count, into
``xro_o`` with ``abort`` set (also a parity program); the read-out unit completes it
``ABORTED`` without a read. An abort in the cycle the waiter is consumed applies too (the
command is accepted in that cycle). A read-out request waiting in ``xro_o`` gets ``abort``
set; one taken in the abort's cycle is aborted by the read-out unit. The tag compare of a
slot runs beside the die credit select of the release, so it adds no level to the ring
selection. A locked context is unlocked by the first of two events: the engine takes the
waiter's read request, or the front end takes the waiter's completion request
(``cpl_req``, whose tag is the slot's: a waiter that ends without reading, aborted in its
slot, in the scheduler's queue or in the read-out unit before its read). A waiter that has
sent a read request completes only after it was taken (``a_cpl_no_read``). Tested by
``fe_xor_abort`` (both configurations: the ``fe_xor`` traffic with one abort every eight
cycles on average, most of them of waiters not yet sent out, and 30 % of the served parity
programs completing without a read: every aborted release names an aborted waiter, leaves
at any count and holds its context until its completion request; every unread completion
unlocks its context; the run ends with nothing outstanding).

Die credits and the copyback credit hold
----------------------------------------

``idn_fe_cred`` keeps per die a credit counter that starts at ``DIE_Q_DEPTH`` and gets one
credit per ``cmd_credit_i`` pulse. An issue takes one credit of its die, a copyback one of
its source die and one of its destination die in the same cycle (two of the die when they
are one), a parity program leaving its aside slot one of its die. A copyback never holds one
credit while it waits for the other, so copybacks that wait for each other's dies cannot
deadlock on credits. Per die four flags are registered from the next count (a credit
returned in one cycle can be taken in the next): at least one and at least two credits, and
at least one and two beyond the holder's need (below).

*Credit hold.* One register (ring, source die, destination die). A copyback whose action
finds its credits missing records itself when the register is empty and its ring is enabled.
While it is recorded, the holder (the head of the recorded ring, its copyback) may take any
credit; every other command, and every parity program leaving its aside slot, may take a
credit of a die only if the die keeps, after the take, the credits the holder needs of it
(one of each held die, or two of the die when source and destination are one die);
otherwise it waits as for a missing credit (action 5). The register clears when the
holder's ring consumes its head (the copyback dispatched, or consumed as a busy tag), when
the holder's ring is disabled (``SQ_SIZE`` 0), or at reset. The need is computed from the
registered hold, so in the cycle after a change of the register the non-holder flags are held
low. A copyback that waits while another copyback holds waits as a plain descriptor and
wakes also when the register is empty (its ring enabled), so that its next action can
record it (not while its ring is barred or held off, below). A holder that waits for its
bucket (action 4) keeps the hold; the held credits then wait with it.

*Bar after a release (fairness).* Without more, a ring that posts copybacks back to back
records the hold again in its next action after each release, and the other rings' commands
to the held dies get only the credits beyond the holder's need (a scratch run before this
rule: 219 reads against 4,639 copybacks in 200,000 cycles). So a ring may record the hold
``max(W_h, 1)`` times in a row, its turn of the weighted round robin (``W`` the ring's
``SQ_WEIGHT``); a copyback of ring ``h`` to the held dies dispatched in its round (below)
without the hold, its credits being there, counts in the turn as a release. The release
(or such a dispatch) that ends its turn starts a *bar*: one register (ring ``h``, the two
held dies, and per ring ``r`` a count of dispatches owed: ``max(W_r, 1)`` less the ring's
takes in the round (below, at least zero) for every other ring whose head waits for a credit
of a held die at that release, zero for the others). While the bar stands:

* ring ``h`` records no hold (its copyback is not woken by the empty register either);
* while a ring owed dispatches waits for a barred die, every command of a ring not owed any
  that needs a credit of a barred die waits as for a missing credit (it is not woken for it,
  and a copyback records no hold), so the owed rings take the returned credits, in the order
  of the weighted round robin among them;
* a ring's count falls by one at each of its dispatches (any descriptor consumed), and drops
  to zero when its ring is disabled or when another ring consumes a descriptor while its own
  head does not wait for a barred die (its turn has passed, as in the arbiter);
* the bar ends when no count is left, or when commands other than ring ``h``'s (parity
  program releases included) have taken ``T = SUM_{r != h} max(W_r, 1)`` credits of the
  barred dies since it started, or when ring ``h`` is disabled; a later bar replaces it.

Ring ``h``'s copyback may be dispatched with its credits while the bar stands and no owed
ring waits for a barred die, as any waiting descriptor. Cost: per ring an 8-bit count and a
flag, one 8-bit count of ``h``'s releases, an 11-bit count of credits taken and the 10-bit
``T``, all registered; the held-off condition is a compare of the waiting command's dies
with the two barred dies (the same compares as the hold's), beside the flag lookup of the
wake logic.

*Takes in the round.* The credits beyond the holder's need that the other rings take while
the hold waits go to whichever waiting ring the arbiter reaches next, not by weight (a ring
whose head waits for a credit does not request, so a ring of weight 1 takes about as many
of them as a ring of weight 6). So they are counted against the ring's share. The *round*
of ring ``h`` (the ring of the last hold, ``h`` and the two held dies kept after its
release) lasts while its hold stands, while its bar stands, or while its head is a
copyback that waits for a credit of the two held dies. Per ring ``r != h`` a count of its
dispatches that take a credit of a held die in the round (its *takes*):

* a ring whose takes have reached ``max(W_r, 1)`` is held off the held dies for the rest of
  the round: a command of it that needs a credit of a held die waits as for a missing
  credit, and the ring is not woken for it (its share of the round is spent; the credits it
  leaves go to the holder, to the rings that have not had theirs, or stay in the counter);
* the bar that ends ring ``h``'s turn owes each waiting ring ``max(W_r, 1)`` less its takes,
  so a round gives ring ``r`` at most ``max(W_r, 1)`` dispatches to the held dies while it
  stands, and with every ring backlogged on the held dies about that many;
* the counts start again at zero when a bar ends (a new round), when a hold is recorded by
  another ring or of other dies, and a ring's when the ring is disabled.

A ring is held off only in a round, and a round ends within the bounds below (the hold's,
and the bar's), so no ring is held off without end. Cost: per ring an 8-bit count (at most
``max(W_r, 1)``, asserted never to wrap), the registered compare with the weight, the
registered 8-bit difference that the bar loads, a registered take flag and a registered
held-off flag; the round condition compares the holder ring's waiting command with the two
held dies. Every stage is registered: a take sets its flag in the cycle after the dispatch,
the count moves one cycle later, the compare and the difference one cycle after that, all
within the ``BPD + 5`` cycles before the next action; the held-off flag of a waiting ring
is registered from the waiting command (the checked one in the cycle it starts to wait) and
joins the wake as the bar's held-off condition does, and the checked command's held-off
condition is registered with its credit decision. No new path runs from a credit flag to
the dispatch select.

*Shares.* With every ring backlogged on the held dies, a round of the hold and its bar gives
ring ``h`` ``max(W_h, 1)`` copybacks and every other ring ``max(W_r, 1)`` dispatches to the
held dies (its takes while the hold waits, then the rest in the bar, in the weighted round
robin's order), so the dispatches to the held dies follow the weight shares. The tolerance
the tests apply: each ring's share of the dispatches to the held dies within 25 % of its
weight share (the ``fe_wrr`` tolerance), with equal weights (``fe_cbfair``) and with
unequal weights when no ring is held by its tags (``fe_cbfair_rand`` and ``fe_cbfair_w``,
datacenter). Measured on a copy of the random bench whose share check only prints, with
its round parameters drawn before the traffic so that both designs ran the same rounds
(eight seeds, 96 rounds, 261 ring shares): without the takes in the round 17 shares were
outside the tolerance (from 0.80 to 1.81 times the weight share: readers of weight 1
above it, copyback rings below), with them one (from 0.85 to 1.38 times). In the 48 rounds
whose readers post only to the held dies (132 shares) every share was within 21 % of its
weight share, 110 within 2 % (before: 66 within 2 %, the worst 1.81 times); the worst, 1.21
times, is a copyback ring of weight 1 with a die service gap of two dispatch times (credits
less scarce: its copybacks often find their credits and go without the hold). The one
outside: a copyback ring of weight 1 against readers of weights 8, 5 and 7 that post 21 %
of their reads to other dies, 0.066 of the dispatches against 0.048 (0.073 before): a
reader whose head is a read of another die at a release is owed nothing in that bar, an
owed dispatch may go to another die, and takes outside a round are not counted. The held
dies took as many credits in those rounds as without the rule (+0.1 %; at most 4.3 % fewer
in one round); there were 1.4 % fewer dispatches, as the copyback rings, which take two
credits each, got their weight shares; the longest copyback wait was the same (648 cycles,
at most 0.22 of ``B``). Not bounded: the
shares among rings that wait for the same die outside a round (a ring whose head waits for
a credit does not request, and the arbiter's turn passes it, as for any die credit
wait).

*Bound after a release.* Let copyback ``C`` of ring ``h`` come to its ring's head when a bar
of ring ``h`` starts, with ``Q = DIE_Q_DEPTH``, ``L = LIVE_BOUND`` and ``DMAX`` the ``D`` of
above with the sum over all rings (the longest wait of a ring that requests dispatch
continuously). Split the bar into windows of ``L + DMAX`` cycles. In each window either a
ring's count falls, or ``C`` is dispatched, or at least ``Q`` credits of a barred die were
taken by other commands: take a ring ``r`` still owed dispatches; if its head waits for a
barred die ``X``, every entry that was in ``X``'s queue at the start of the window has left
within ``L``; if ``X`` then has a free credit throughout the last ``DMAX`` cycles, ``r`` is
woken throughout (the other rings are held off ``X``), is selected and dispatched, and its
count falls; otherwise ``X``'s queue was full at some point, with ``Q`` entries taken in the
window. If ``r``'s head does not wait for a barred die, its count drops at the next
dispatch of another ring, and with no other ring dispatching the barred dies drain within
``L`` and ``C`` is dispatched with its credits within ``DMAX``. The counts sum to at most
``T`` and ``T`` taken credits end the bar, so the bar ends within ``(T + ceil(T / Q)) * (L +
DMAX)`` cycles; ``C`` is then woken by the empty register and acts within ``DMAX`` cycles
(recording the hold), and is dispatched within ``L + 1 + D`` cycles after that (above). So
``C`` is dispatched within

``B = (T + ceil(T / Q)) * (L + DMAX) + DMAX + L + 1 + D``

cycles of its ring's previous copyback, when no other ring's copyback records the hold
meanwhile (each such hold adds its own ``L + 1 + D``). A copyback that does not come after a
bar of its ring has the bound of above (``LIVE_BOUND + 1 + D`` from its record). With four
rings of weight 1 (``T`` = 3, ``Q`` = 8): ``B`` = 4 ``L`` + 5 ``DMAX`` + 1 + ``D``.

The takes in the round leave ``B`` as it is: the owed counts are at most ``max(W_r, 1)``
each and still sum to at most ``T``; a ring owed dispatches is never held off the barred
dies by its takes (at the bar's start its takes and its owed dispatches sum to at most
``max(W_r, 1)``, and each of its dispatches that raises the first lowers the second), so
the window argument above holds; the hold-off keeps only the other rings' commands from
credits, never ring ``h``'s, so ``C`` is woken and dispatched as before; and a bar started
by a copyback of ring ``h`` dispatched without the hold is a bar like any other, ``C``
being its ring's next copyback.

*Bound.* Let copyback ``C`` of ring ``h`` record the hold in cycle ``t0``, with both its die
queues full. From ``t0`` no other command takes a credit that ``C`` needs: a take by another
command leaves each held die at least ``C``'s need of it, so a held die that has reached
that need keeps it. The scheduler returns a die's credit when an entry
leaves its queue (issued to the channel, or cut), and every entry does so within
``LIVE_BOUND`` cycles of its insert (die scheduler chapter, Liveness); the entries of a full
queue were inserted before ``t0``, so ``C``'s credits are all back by ``t1 <= t0 +
LIVE_BOUND``, whatever the other rings post. From ``t1`` (flags registered in ``t1 + 1``)
ring ``h`` requests dispatch and is served at its turn of the weighted round robin: at most
the descriptor in progress and ``SUM(max(W_r, 1))`` descriptors of the other rings
(``idn_wrr_arb``: the owner of the turn and the rings after it, each for its weight) come
before it, each ``BPD + 5`` cycles from selection to selection, and up to ``XCTX`` cycles of
parity program and read-out releases, which go before a selection. So ``cmd_o`` carries
``C`` at most

``D = 1 + (2 + SUM_{r != h} max(W_r, 1)) * (BPD + 5) + XCTX``

cycles after ``t1``, when every action of another ring in between consumes its descriptor
and ``C``'s program bucket is eligible (each action of another ring that ends in a wait,
possible only when that ring was woken by a credit, a bucket, a tag or an XOR condition that
another action used first, or for the first action of a new head that finds its credit
missing or its ring held off the held dies, adds ``BPD + 5`` cycles; a bucket below zero
adds its refill time). With four rings of weight 1: ``D`` = 35 cycles in datacenter
(``BPD`` = 1, four XOR contexts), 67 in boot (``BPD`` = 8, one context). So ``C`` is
dispatched within ``LIVE_BOUND + 1 + D`` cycles of ``t0``.

*After a copyback.* ``cmd_o`` carries no command in the cycle after a copyback (asserted):
the scheduler enters the copyback's program entry then. The next action comes at least
``BPD + 5`` cycles after it, and the parity program release, the only other source of
``cmd_o``, is held in that cycle.

Bandwidth regulators
--------------------

Each submission ring has two token buckets (``idn_fe_bkt``, instantiated by the dispatch
unit): one for read data and one for program data, each with a rate, a burst limit and an
enable (registers ``BKT_CTRL``, ``RD_RATE``, ``RD_BURST``, ``WR_RATE``, ``WR_BURST`` of the
ring and one ``NODATA_CHARGE``, register chapter). All reset to zero: regulators disabled.

Formats. A rate is unsigned fixed point, bytes per core cycle with 16 fraction bits in
[23:0] (8 integer bits): resolution 1/65,536 byte per cycle (about 6.1 kB/s at 400 MHz), at
most 255.99 bytes per cycle. A burst limit is [23:0] bytes (at most 16 MiB - 1 byte). The
no-data charge is [15:0] bytes. No division anywhere: the rate is added every cycle.

Level. A bucket holds a signed level in bytes with 16 fraction bits, 42 bits wide: 26
integer bits (sign, 24 burst bits and one bit of margin). Every cycle the level becomes
``min(BURST, level + RATE - charge)``: it saturates at the burst limit and never wraps.
A command is charged when it is dispatched (action 6):

* read and raw read: the read bucket, selected sectors times the sector size
  (``SECTOR_BYTES``: 1 KiB datacenter, 512 B boot; raw commands are charged as their ECC
  forms, by the same sector count);
* program and raw program: the program bucket, selected sectors times the sector size;
* erase: the program bucket, ``NODATA_CHARGE``;
* copyback: the program bucket, ``NODATA_CHARGE`` (it moves no host data and takes a die's
  program time, as an erase does);
* reset, read ID, read status, set and get features: the read bucket, ``NODATA_CHARGE``.

The largest charge is 32 KiB datacenter (two planes of 16 sectors of 1 KiB), 4 KiB boot, or
``NODATA_CHARGE`` (at most 64 KiB - 1), below the 2^24 bytes the level's negative range
holds, so the level stays above minus one largest charge.

Credit then debt. A descriptor is dispatched when its bucket's level is at least zero
(sign bit clear); its charge may take the level below zero. A descriptor whose bucket is
below zero makes its ring wait (action 4): the head descriptor stays in the prefetch buffer
and the descriptors behind it keep their order, the arbiter's grant is cancelled without a
count (as for a die-credit wait), and the ring does not request dispatch until its bucket's
eligible flag is set again, so weighted round robin passes over it and its share goes to
the other rings. Its buffer drains only through dispatch, so when the buffer is full the
ring stops fetching. A disabled bucket is always eligible and its level is held at the
burst limit: a bucket enabled again starts with a full burst; a charge while disabled is
not recorded.

Bound. Over any window of ``W`` cycles a ring moves through a limited bucket at most
``RATE * W + BURST + C`` bytes, ``C`` the charge of the last command it dispatched (at
most one largest charge): the level starts the window at most at ``BURST`` and ends it
above ``-C``. A ring's burst in the sense of "rate times the window plus the burst" is
therefore ``BURST`` plus one command; firmware that needs a hard bound of ``RATE * W + B``
programs ``BURST = B - largest charge``. A backlogged limited ring moves at least
``RATE * W - BURST - C``. A ring whose level stays at or above zero is never held: the
gate reads a registered flag in the cycle of the action and adds no cycle to the dispatch
of an eligible ring, so a ring under its limit is not slowed.

Timing (400 MHz): per bucket three register stages. Stage 0 registers the enable, rate,
burst and the charge (presented by the dispatch in the action cycle). Stage 1 registers the
step ``RATE - charge`` and the saturation limit ``BURST - step`` (two adds from registers,
in parallel). Stage 2 registers the level: one 42-bit adder (``level + step``) in parallel
with one 42-bit compare (``level > limit``, which is ``level + step > BURST``), then a
three-way choice (held at the burst while disabled, saturated, or the sum); the eligible
flag (level at least zero, or disabled) is registered with the level. A charge reaches the
level three cycles after dispatch; while it is on its way the bucket's flag is held low.
The next action on the same ring comes at least ``BPD + 4`` cycles after a dispatch, so the
hold never delays an eligible ring. A rate, burst or enable write takes effect three cycles
after it reaches the front end; a burst limit lowered below the level sets the level to the
new limit in one step; a rate change applies from the next step, without a transient.

Tag table
---------

Busy bits in flops (set by dispatch, cleared by the completion writer) with a busy count for
``busy_o``; a second bit per tag marks a completion write in flight. Two ``idn_ram_tp`` by
tag: meta data (ring, completion class, interrupt flag) for the completion writer, and the
scatter list with the sector mask (``idn_sgl_t``, 416 bits) for the DMA. The lookup port is
always ready and answers in order two cycles after the request (RAM read and an output
register), with no back-pressure. A copyback's meta word records completion class program (it
counts in ``CMD_COUNT`` programs, an invalid copyback too); its scatter list word is written
as for any command (bytes 16..63 hold the destination and zeros) and is never read. Abort by
tag needs nothing here: an aborted command keeps its tag until its completion from the
recovery engine has been written.

Completion writer
-----------------

The completion store (``idn_fe_cpl_store``) accepts a completion request into a register
while the meta RAM is read; then its fields are written by tag into an entry RAM and the
tag is linked into its ring's list (head, tail, next-tag RAM). The writer
(``idn_fe_cpl``) pops a ring's head from the store, or reads an entry by tag for a
rewrite after a write error. Storage is bounded by the tag count and a full ring holds only
its own entries. Each ring also has one slot for an ``INVALID`` completion from dispatch
(dispatch of a ring waits while its slot is full).

A ring is served (round robin) when it has an entry, is enabled, not stopped and not full
(``tail + 1 == head doorbell``). The writer takes the entry, assigns the ring's tail and
phase (1 on the first pass, flipping at each wrap) and advances the tail, forms the 16-byte
``idn_cpl_t`` and writes it through the AXI write client at ``base + 16 * tail``: one beat
with 16 byte strobes at 512 bits, two full beats at 64 bits. Up to eight writes are in
flight, each in a slot (tag, ring, index, phase, class, interrupt flag, error status). After
its write response the tag is freed and ``cpl_ev_o`` pulses (interrupt flag, class, status
not OK). One completion is formed every ``4 + beats`` cycles; the write latency overlaps
through the in-flight slots.

A completion write error stops that ring (``cq_stopped``) and raises a CQ write error event
(tag, ring, index). The entry keeps its slot, index and phase and its tag stays busy; after
``cq_restart`` it is written again before any new entry of that ring, so the ring has no
hole. Entries of the ring already in flight complete normally.

Error events of fetch, dispatch and completion writer are merged, one per cycle, in that
priority; a source holds its event (and stops taking the input that could raise another)
until it is taken.

Assertions
----------

Handshake stability on the client ports, the completion request and the error event
sources (every payload field, ring index included); no read data for a ring without a fetch
in flight; a fetch within 4 KiB and the ring; buffer counts within ``PREFETCH``; pops only
of landed descriptors; credits only taken when available and never above ``DIE_Q_DEPTH``;
a tag taken only when free, freed only when busy, scatter list and meta reads only for busy
tags; invalid completions only into free slots; a store pop only of an available head and
never together with a read by tag; no completion written to a full ring; write responses
only for busy in-flight slots; one-hot grants; per die never more credits taken than
available (``idn_fe_cred``); a copyback's issue taking one credit of each of its dies, or two
of its one die, in one cycle; while the hold is recorded, every take other than the holder's
leaving each die the credits the holder needs; the hold recorded only while empty and with
its ring enabled, stable until it clears, acted on only with the holder's copyback and
cleared by its issue; the bar: the barred ring owed nothing, no ring owed more than its
weight, the taken-credit count never past its target by more than one cycle's takes, the bar
ended in the cycle after its condition, no hold recorded by the barred ring, the barred
ring's copyback woken only by its credits, and while an owed ring waits for a barred die no
command of a ring not owed any taking a credit of a barred die; the takes in the round: no
credit of a held die taken in the round by a ring whose count has reached its weight, no
count incremented at its largest value (no wrap; the owed difference is loaded only when the
count is at least zero and below the weight, so it never underflows), no count update in the
cycle of a bar start or of a new hold, and a bar's owed counts loaded from the differences
of the current counts; no command in the cycle after a copyback and no parity program
release then; the destination fields zero on every other kind; a bucket charged only while
eligible, its level never above the burst limit it was computed with and never below minus
one largest charge; a dispatch charge registered before the check result.

Tests
-----

``tb_idn_fe`` drives the unit with a host memory model on the client ports (random latency
and ready, error injection), a firmware model (descriptors with the reference rules of the
descriptor section, doorbells, completion rings read by phase and compared field by field)
and a scheduler, DMA and recovery stub (commands against the reference decode, per-die queue
depth, scatter lists, completion requests with random status). Tests in both configurations:
``fe_rand``, ``fe_wrr``, ``fe_prefetch``, ``fe_tagbusy``, ``fe_credit``, ``fe_cqfull``,
``fe_fetcherr``, ``fe_cqerr``, ``fe_reset`` (reset with traffic in flight), ``fe_reg``
(regulators, below), ``fe_xor`` (XOR control: accumulates with and without clear, parity
programs, XOR read-outs and invalid XOR bytes on four rings against an engine and read-out
model: every accumulate registered in the cycle before its command issues, clears and
read-outs only at count zero, a waiter released only at count zero with every earlier
accumulate of its ring and context finished, no accumulate registered while a waiter of its
context released or posted before it on its ring has not read the context); each ends with
every descriptor resolved, every tag free, heads at the tails and completion events matching
the completions read.

``fe_cb`` (copyback, both configurations; test plan, Copyback: front-end, recovery-engine
and DMA benches): every invalid rule of opcode 12, the destination fields, both credits in
one cycle, the credit hold and its bound (above), ``NODATA_CHARGE`` on the program bucket,
class program. The other tests draw their undefined opcodes from 0 and 13..15 (and 11 with
another opcode's fields), never 12. Measured (``fe_cb_dc``, ``fe_cb_boot``, rings of weights
1, 8, 8, 8, three rings posting to the copyback's destination die): the copyback on
``cmd_o`` at most 112 cycles (datacenter, ``D`` = 161) and 27 cycles (boot, ``D`` = 340)
after its last needed credit was back; a read bucket at zero let three copybacks and one
read through, a program bucket of 3.5 ``NODATA_CHARGE`` four copybacks.

``fe_cbfair`` and ``fe_cbfair_rand`` (both configurations) and ``fe_cbfair_w`` (datacenter;
fairness of the hold, its bar, the takes in the round and the bound ``B``). The stub serves
each of the two dies once every ``gap`` cycles (credits scarce), a ring posts copybacks
from die ``a`` to die ``b`` back to back and the other rings post reads to ``a`` and ``b``,
each ring holding up to a quarter of the tags; over a window the test counts each ring's
dispatches to the two dies and each copyback's time from its ring's previous copyback on
``cmd_o``, and checks the shares (25 %, above) and ``B`` (with the stub's liveness bound
``Q * (gap + dly_max) + 1`` for ``L``). ``fe_cbfair``: weights 1, 1, 1, 1, 40,000 cycles,
the copyback ring 0 on two channels, on one channel and on one die, then ring 2.
``fe_cbfair_rand``: six rounds, random weights 1..8, copyback ring, dies (one die in a
quarter), gap, readers and a part of their reads to other dies; the shares are checked in
datacenter and printed in boot (16 tags, four per ring: a ring's open commands, not the
arbiter, limit a copyback ring's share there). ``fe_cbfair_w``: five fixed rounds of
unequal weights (1, 3, 6, 7 with the copyback ring 3 and readers 0 and 2; 6, 1, 3, 8; 1, 8,
7, 2; 2, 6, 1, 2; 3, 8, 2, 1), readers posting to the two dies only, 20,000 cycles each,
shares checked; only in datacenter (with 16 tags the tags limit the shares), and it fails
in another configuration. Measured (the benches of make test, this version):
``fe_cbfair_dc`` shares of ring 0 (copybacks) 0.258, 0.254, 0.250 and (ring 2) 0.257, the
readers 0.241 to 0.257, longest copyback wait 120 cycles (``B`` 1,366 at gap 24);
``fe_cbfair_boot`` ring 0 0.246, 0.245, 0.250, (ring 2) 0.233, readers 0.249 to 0.262,
longest wait 260 (``B`` 2,713 at gap 52); ``fe_cbfair_rand_dc`` in its first round (weights
1, 3, 6, 7; readers rings 0 and 2; without the takes in the round ring 0 took 0.095 against
its weight share 0.071 and the test failed) 0.071, 0.429 and 0.500 against 0.071, 0.429 and
0.500, over its six rounds every share within 18 % of its weight share (round 4, whose
reader posts 21 % of its reads elsewhere: the copyback ring 1.18 times, the reader 0.89
times), in the other five rounds within 2.1 %, longest wait 360 (``B`` 3,374);
``fe_cbfair_w_dc`` every share within 3 % of its weight share (without the takes in the
round it fails in its first round: ring 0 0.103 against 0.071), longest wait 193 (``B``
2,142).

Measured with ``fe_wrr_dc`` and ``fe_wrr_boot`` (weights 8, 4, 2, 1, all rings
backlogged, fast scheduler): 534, 268, 132 and 66 of 1,000 commands (datacenter) and 532,
268, 134 and 66 (boot) (weight shares 533, 267, 133, 67); the test accepts 25 % deviation
per ring.

Regulator tests. ``tb_idn_fe_bkt`` compares the level and the eligible flag of one bucket
every cycle with a cycle model written from the formulas above (``fe_bkt_sat``: saturation
at the burst limit; ``fe_bkt_extreme``: the largest rate, burst and charges, rate zero,
the deepest debt, no wrap; ``fe_bkt_change``: rate and burst changed while running, the
burst lowered below the level; ``fe_bkt_enable``: the enable toggled mid-run;
``fe_bkt_rand``: all at random), each in both configurations. ``fe_reg`` runs four
backlogged rings of weight 1, ring 1 limited on its read bucket and ring 2 on its program
bucket (erases at ``NODATA_CHARGE``), rings 0 and 3 unlimited; the bench computes every
command's charge from its descriptor by the rules above. Checked: over 20,000 cycles each
limited bucket moves between ``RATE * W - BURST - C`` and ``RATE * W + BURST + C``; every
ring dispatches in ring order; rings 0 and 3 dispatch at least four times ring 1's commands;
ring 1 holds at most ``PREFETCH`` fetched descriptors and reaches ``PREFETCH``; ring 1's
bucket disabled mid-run at least doubles its rate; enabled again at twice the rate, the
bound holds with the new rate. Measured (``fe_reg_dc``, ``fe_reg_boot``): ring 1 read
bucket 644,096 bytes against a rate times window of 645,000 (datacenter, 32.25 bytes per
cycle) and 45,568 against 45,000 (boot, 2.25); ring 2 program bucket 336,896 against
325,000 (datacenter, burst 8 KiB) and 24,576 against 25,000 (boot); commands in the window
1,496 / 120 / 112 / 1,497 (datacenter) and 695 / 63 / 33 / 695 (boot) for rings 0 to 3.

At the top level (``top_regulator_dc``, 100,000-cycle window, rings 1 and 2 at 2 bytes per
cycle with a 32 KiB burst, one-plane commands of 16 KiB): with the regulators off the rings
moved 524,288 / 573,440 / 491,520 / 819,200 bytes; with them on 1,081,344 / 196,608 /
196,608 / 819,200 (rate times window plus burst 232,768 for rings 1 and 2; ring 3, under its
limit, 0.00 % apart). ``top_regulator_boot`` (40,000 cycles, a quarter byte per cycle, 4 KiB
burst, 2 KiB commands): off 75,776 / 73,728 / 8,192 / 20,480, on 90,112 / 10,240 / 10,240
/ 20,480 (bound 14,096 for rings 1 and 2; ring 3 0.00 % apart). Ring 3 posts at a fixed
interval, so one command is 2 % (datacenter) or 10 % (boot) of its window: the 2 % check
resolves one command.

Not covered by a test: covergroups (none yet), a ring size or base changed while the ring
holds descriptors (firmware must quiesce a ring before reprogramming it).

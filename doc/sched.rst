Die scheduler
=============

``idn_sched`` takes validated commands from the front end (credited per die), keeps them per
die, and hands NAND operations to the channel sequencers. Files: ``idn_sched`` (top, insert
and copyback insert, copyback outcome register, chain release output), ``idn_sched_cst``
(command store and copyback head RAM with their read port), ``idn_sched_pf`` (program and
copyback fetch sender), ``idn_sched_die`` (one per die: take records, offers, chain release),
inside it ``idn_sched_ent`` (the entry array: insert register, entry updates, credits, CUT
events, the liveness counters) with ``idn_sched_cam`` (block CAM, dependency, age and merge
matrices), ``idn_sched_sel``
(entry classification, reservation choice, candidate selection), ``idn_sched_dst`` (die
state: active program or erase, suspend, cache follower, channel reset, the count of reads
that overtook a ready operation that is no read and the die's turn) and
``idn_sched_retry`` (the retry sequence of the die), ``idn_sched_rtq`` (the retry request
port: per-die queues of retry requests), ``idn_sched_res`` (reservations),
``idn_sched_share`` (channel share of the read reservations), ``idn_sched_bld`` (channel
arbitration, operation builder), ``idn_sched_evq`` (events to the recovery engine),
``idn_sched_pkg`` (local types).

Liveness
--------

Resources an operation can wait for, in the order every wait respects (an operation holding
a resource waits only for resources further down the list, never for one above it):

1. **The reservation port** (one request at the buffer manager at a time).
2. **Buffer slots** (the free count) and **the program quota** (slots programs may hold).
3. **The die**: its active operation (program or erase, possibly suspended), the cache
   follower it owes, and the retry sequence that holds it exclusive.
4. **The channel bus**: the channel's output register and the sequencer.

The rules that keep each wait pointing down the list:

* The port holds only a request the buffer manager grants now. Reads and programs are two
  classes, each all-or-nothing and in order within itself: the read head (one die's read or
  retry reservation, chosen round-robin) is presented only when its count fits the free
  count, the program head (the oldest program of one die, the die chosen by its channel's
  need, see Reservations; once chosen it is not overtaken by another program) only when it
  fits the free count and the program room (``buf_free_i``, ``buf_prog_room_i`` from the
  buffer manager).
  Between two grants the free count only grows (the scheduler is the only client that
  reserves, and it reads the count after its previous grant took effect), so a request that
  fit when chosen is granted at once. A class that waits never holds the other, and reads
  do not keep a program from the port: a read granted while a program offer fitted and no
  program head was chosen makes the next choice open on the offers alone, and the head then
  takes the next fit before the reads; after eight read grants while a program fits the
  program room, the reads (but a retry sequence's) are held until a program is taken
  (Reservations). A held read holds nothing: the slots drain without the port, and a retry
  sequence, which holds its die and may hold that die's programs and their quota, is not
  held.
* The program quota in force is at most ``BUF_SECTORS`` minus the largest read reservation
  (two planes of a full page; checked at elaboration, and the buffer manager limits the
  register value). Reads therefore find room as soon as the read slots in use drain.
* Slots are released without the port: a read's slots free after its data reaches host
  memory (or at once, by a chain release, when the read timed out before its data came
  out); a program's one by one as the channel reads its data out for the die (sequencer
  chapter, Program slot frees), or when its fetch failed.
* The channel share only orders read reservations: a request without priority is chosen
  whenever none with priority asks, and it fits once ``MAX_RD`` slots more than its count
  are free, which the draining slots always reach (programs hold at most
  ``BUF_SECTORS - MAX_RD``). A channel's count falls as its reserved reads land, so every
  die regains priority once its channel's reads are out.
* A read gets ``cache`` only when its follower already holds its slots; a die is never
  pinned to a follower that still waits for a reservation. To keep cache chains, up to two
  reads per die are reserved ahead, and a ready read waits up to 255 cycles for the next
  read of the die being reserved.
* A program reserves (and takes quota) only when nothing it waits for, directly, by the
  block CAM or through a die-wide operation (the reach matrix, the closure of the dependency
  matrix), is a read without slots. A program holding quota therefore waits only for the
  die and the channel.
* A retry sequence takes its die only once no read of the die holds slots unissued (those
  reads run first); during the sequence the die reserves no read. The sequence's own
  reservation never waits for slots held by a read that waits for the sequence.
* The retry request port never holds a request: it takes one per cycle (``retry_ready_o``
  is constant) into the queue of the request's die, and a die takes the head of its queue
  whenever its one-entry request register is free. The queues cannot overflow: a queue is
  a linked list of tags, and a tag has at most one request outstanding (the recovery engine
  sends a tag's next request only after events of its previous attempt, which the die
  produces only after taking that request), so it is in at most one list once; a done
  request without restore, whose tag completes once the port has taken it and may be in use
  again before the die takes the request, is only counted per die. So a request of one die
  never waits for another die, and the retry requests of several dies go forward together; a
  request waits only for its own die's earlier requests, each of which ends (its attempt is
  bounded like any operation, and its done request restores or ends the sequence).
* Every other wait of a die is bounded: reads first (255 cycles), a program for its partner
  (255 cycles), reads per suspend (four), suspends per operation (``susp_max``), and reads
  overtaking a ready operation that is no read (a program with its data in, an eligible
  erase or die-wide operation; Dispatch, rule 5): while the die has no program or erase
  active and no retry sequence, at most ``SCH_RD_OVT`` (eight) reads are issued while one
  is ready; then the oldest ready program, else the oldest eligible erase or die-wide
  operation, is the die's next choice, after at most two more reads (the read already
  offered or being built when the turn came, and the cache follower that read owes, which
  carries no cache). So at most ten reads go before each operation that is no read issued
  on the die, and a ready program waits on its die for at most the older ready programs
  (oldest first, fewer than the die's ``DIE_Q_DEPTH + SCH_INFL`` = 12 entries), each after
  at most ten reads, and ten reads more: at most 11 other operations and 120 reads, plus the
  reads of the suspend windows of a program or erase running meanwhile (four per suspend,
  ``susp_max`` suspends per operation). ``idn_sched_die`` asserts the ten reads
  (``a_ovt_bound``). Programs overtaking an eligible erase or die-wide operation, or a read
  that holds its slots, are bounded alike: at most ``SCH_PG_OVT`` (four) programs are
  issued while one waits; then, at the die's program turn, no program gets ``cache`` (a
  cache program chain ends with the follower it owes) and the erase or die-wide operation
  goes before the programs once it fits the in-flight bound (programs whose credit already
  returned, waiting to be issued again after a channel reset, take no room and still go).
  So at most six programs (the four, the program already offered or being built when the
  turn came, and the follower it owes) go before each erase or die-wide operation issued,
  each after at most ten reads, and a read that holds its slots waits for at most six
  programs of a cache chain. ``idn_sched_die`` asserts the six programs (``a_pgo_bound``).

So slots and quota always drain, the port always moves, and every queue entry is issued.
``idn_sched_ent`` checks it: every entry in use is issued, cut or freed within
``LIVE_BOUND`` cycles (a parameter of ``idn_sched``) while its channel is not in reset (one
counter per entry and a plain assertion; the bench checks the same counters against the
bound of its test, see Test). Changing ``prog_quota`` to a lower value while
programs hold slots may hold a program at the port until program slots free; it does not
stop the block, since program slots drain without the port.

A copyback (copyback chapter; operations of the next release) is two entries of one tag: a
read entry on the source die and a program entry on the destination die that waits for its
data in ``CB_WAIT``. The argument above extends to it by these rules:

* Both entries are inserted together (the program entry one cycle after the read entry),
  and every CAM dependency points to an older command; the program entry never depends on
  its own read entry (same tag), it waits for the read's data instead. Along any chain of
  waits (command age, read before program) strictly decreases, so copybacks that cross each
  other's blocks run in command order.
* The program entry in ``CB_WAIT`` never blocks its read: it is not ready, so it is never a
  candidate, a two-plane partner (copyback entries do not merge), a cache follower or a
  reason for ``cache``; it holds no die state and nothing of its channel. On the same die
  the read is issued under the die's ordinary rules; on the same channel the program entry
  never takes the output register, the builder or the sequencer's pending register; across
  channels the read depends only on its own die and channel.
* The copyback reserves its chain in the program class, in command order with the programs
  of both its dies (its read entry holds its place in the source die's order; while it
  heads a die's order and cannot be granted, the die offers the next program that is no
  copyback and waits for no member of the order, see Reservations), against the
  quota, and only when its program entry reaches no
  read without slots and its read entry is eligible (every older entry of its block on the
  source die has ended: a program without slots there would wait for quota the copyback
  then holds, and a ready read is dispatched without a dependency check). From its
  grant on it waits only further down the list: the source die and channel (a copyback read
  triggers no suspend), the retry sequence, whose re-reads of a copyback run on its own
  chain and reserve nothing, units that never wait for a reservation (the recovery engine's
  outcome on ``cb_i``, the fetch sender, the DMA's re-encode, the codec), then the
  destination die and channel. So a copyback holding quota before its program has data
  releases it in bounded time, slot by slot at the data input or whole by the DMA's discard.
  Its slots are all program-class slots within the quota, so they never take the read room
  that a retry sequence holding a die waits for.
* The read entry is never offered to the read class; no chain release is sent for a
  copyback's chain (its slots leave by the program's data input or the DMA's discard).

The liveness assertion covers both entries: the read entry as any entry; the program entry
in every state except ``CB_WAIT`` (there it waits for the recovery engine), within
``LIVE_BOUND`` while the destination channel is not in reset; and it leaves ``CB_WAIT``
within ``CB_BOUND`` cycles (a parameter, 0 disables it) while the source channel is not in
reset. In ``CB_WAIT`` it is never a candidate, partner or follower, and every outcome on
``cb_i`` finds its program entry in ``CB_WAIT``.

Structure
---------

* **Command store** (``idn_sched_cst``): an ``idn_ram_tp`` of ``NUM_TAGS`` commands, written
  at acceptance, read when an operation is built (sector masks, feature bytes), when a
  program fetch is sent (``idn_sched_pf``) and when a retry request is completed. Its read
  port serves the builder, then fetches, then retries (fixed priority; every client waits at
  most a few cycles).
* **Insert register**: each die engine registers the command of its die (``ins_valid_i``,
  the command and its copyback flags) and inserts it in the next cycle: the block CAM
  compares and the entry write read the die's own register, not ``cmd_i`` (see Timing). A
  command is therefore inserted one cycle after its acceptance and visible to reservation
  and dispatch one cycle after that. The queue credits need no change: a command in the
  register is counted by the front end as outstanding and holds no entry, so the entries
  queued plus the command in the register stay within ``DIE_Q_DEPTH``, and the in-flight
  bound keeps a free entry for it. An abort of the tag in any cycle from the acceptance up
  to the insert marks the new entry: the load carries the aborts before the register (the
  acceptance cycle's, and for a copyback's program entry those of both cycles before its
  insert), and the die compares the insert cycle's abort with the registered tag; from the
  next cycle on the entry is queued and an abort marks it as any queued entry.
* **Retry request port** (``idn_sched_rtq``): three ``idn_ram_tp`` of ``NUM_TAGS`` words
  indexed by tag: the die of each command (written at acceptance, read at the port), the
  request (written at the port) and the next pointer of the per-die lists. Per die a list
  (valid, head and tail tags) and a count of done requests without restore. A round-robin
  choice over the dies with a queued request, a free request register and none in the
  pipeline pops one request per cycle; the request is completed from the command store and
  handed to the die three cycles after the choice plus the command store's wait. A die's
  counted done requests go before its list. The die of a request is read in the cycle the
  port takes it, and a done request without ``restore`` is counted for that die. Its tag
  cannot have a new command yet: the recovery engine presents the command's completion only
  after the port has taken the tag's retry requests (recovery engine chapter, Completion
  order), and the front end accepts the tag again only after that completion was written.
  So the die RAM still holds the die of the request's own command when the port reads it,
  by construction; the engine asserts the order (``a_cpl_after_done_taken``,
  ``a_cmd_tag_free``), and the port asserts that no command of the tag is accepted in the
  cycle it takes the request (``a_no_cmd_same_tag``).
* **Die engine**: ``DIE_Q_DEPTH + 4`` entries. The extra four hold operations that left the
  queue (credit already returned) but are still on the die: an operation of up to two tags
  and its cache follower, or a read run while a program is suspended. An operation is
  dispatched only if the in-flight entries stay within four, so a new command always finds a
  free entry. An entry whose credit was returned stays counted while it waits to run again
  after a channel reset and adds nothing when it is dispatched again; a ready read that would
  exceed the bound is passed over for one that fits. Per entry: state, tag, kind, planes,
  block, page, t, raw, sector count, head slot, pairing, credited, interrupted, data-done
  flags. Four matrices: dependency (``dep[i][j]``: i waits for j), reach (its closure), age
  (``before[i][j]``: j arrived before i, so the oldest member of a set is one AND and one OR
  reduction per entry) and merge. Every matrix and every entry is updated per row with
  one-hot compares of the entry indices of the cycle's pulses (no variable-indexed writes).
* **Takes act one cycle late**: a take pulse (read or retry reservation, program at its turn,
  candidate taken by the builder) is registered in the die engine and acts on the entries
  and the die state in the cycle after the take. A take depends on every die's offer (the
  round-robin choices of the builder and of the reservation unit, the channel share), so in
  its own cycle it reaches only registers: the taker's record (the builder's candidate, the
  request at the port) and the die's record of what it offered (candidate, reserved entries
  and partner, program entry and whether it was aborted). The entry update, and with it the
  block CAM and matrix update, reads only registered pulses. The externally visible timing is
  unchanged: the builder and the reservation unit work from their own records of the take
  cycle. In the cycle after a take the die offers nothing of the kind taken (the take counts
  as a candidate being built or a reservation outstanding), and neither taker could take it
  then (the builder builds one operation at a time, the port holds one request); asserted.
* **Offers are registered**: a die's two offers, the read or retry reservation (its valid
  and sector count, which the channel share and the reservation unit read; the offered read,
  its partner and whether it is the retry's stay in the die) and the candidate operation
  (valid, read flag and the candidate record, which the builder reads), are chosen by the
  selection in cycle n from the entries and die state of n and held in registers of the die
  engine; the takers see them in n+1. The choices across the dies (the share, the
  reservation unit, the builder) and with them every take pulse therefore start from
  registers, not from a die's selection logic, whose choices alone take more than half the
  clock period (see Timing). An offer registered in n and taken in n+1 acts in n+2, as
  before one cycle after its take, and it is still valid in n+1:

  - A reservation offer names reads that were queued, eligible and not aborted in n, and a
    queued read leaves ``QUEUED`` only by its own take. The register drops the offer in the
    cycle it is taken (in the next cycle the take is in flight and the die offers nothing,
    as above), in a cycle in which an abort names one of its reads (the read is marked and
    cut in the next cycle, so it must not be taken then), and on a channel timeout or reset
    done (the selection offers no read during the reset). An abort in the take cycle marks
    the read, which the take then keeps running, as when abort and take fall into one cycle.
    A retry offer is valid while the sequence waits for its reservation, which only the
    reservation's response or a reset done ends. The retry sequence sees the die as not
    quiet while an offer is registered (it may be taken in that cycle), so no read is
    reserved after the sequence took the die.
  - A candidate names entries that were ready (reads, programs) or queued and eligible
    (other kinds), or is a ``SUSPEND``, ``RESUME`` or retry operation chosen from the die
    state. The register drops it in the cycle it is taken and in every cycle with a pulse
    that changes the entries or the die state it was chosen from: an event of the die, a
    channel timeout or reset done, a reservation response, the issue or cancel of the
    operation being built, or an abort naming an entry of the die. The other pulses of a
    cycle (inserts, reservation and program takes, program data) only add entries or make
    entries ready, which the next offer uses; a take moves only the entries it names, and
    a die with a take in flight offers nothing.

  The cost is one cycle from an entry becoming eligible or ready to its offer, and one
  more after each dropping pulse; the reservation port's round trip and the builder's
  latency are unchanged, and the other dies' offers wait in their registers meanwhile.
  Asserted: a registered reservation offer names queued reads (or a retry reservation the
  sequence still wants) and is never present while a take of the die is in flight or a
  reservation of the die is outstanding, nor, as a read offer, while its channel is in
  reset (the retry's own reservation may be offered then, as before); a registered
  candidate's entries are still in the state they were offered in, with no build of the
  die in flight and its channel not in reset.
* **Pulses select their die by compares**: the reservation unit decodes the die of a take
  or done pulse by one compare per die, not by a shift. The synthesis shares shifters whose
  uses exclude each other, and one shifter shared by the takes (port free) and the done
  pulses (request outstanding) made the done pulses, which act on the entries and the block
  CAM in their own cycle, wait for the cycle's reservation choice across all dies. The
  builder's command store request likewise depends on its state register only.
* **Storage and widths**: what each array holds, and why the entry arrays are not RAMs.

  - The command store (``idn_ram_tp``, ``NUM_TAGS`` words) keeps of a command only the
    fields its readers use: raw, the die at the width of the configuration's die count,
    plane mask, block, page, sector mask, t and the feature bytes. The tag is the word's
    address (the read returns the address it was read at), and the kind and the retry
    policy are never read back, so a word is 114 bits plus the die index instead of the
    command's 140 (boot 116, datacenter 119). In the datacenter configuration the store is
    over the 4,096-bit threshold and maps to register-file macros; in boot (16 words,
    1,856 bits) the wrapper keeps it as flops.
  - The retry request RAM of ``idn_sched_rtq`` likewise holds a request without its tag,
    which is the address and is put back from the pipeline's tag register (38 of 46 bits).
  - An entry stores its tag at the width of ``NUM_TAGS`` and its sector count at the width
    of a two-plane page (``sch_ent_fit``; the front end rejects tags and sector masks
    beyond them, and only reads and programs use the count). The bits above are zero in
    every entry, so synthesis keeps neither flops nor compares for them; compares with a
    full-width tag (abort, event, program data) still see the zero bits, so a tag outside
    the configuration never matches. The selection applies the same function to its
    inputs, since it is mapped as its own module. The chain head keeps the full slot width:
    the slot numbers are the buffer manager's (the unit bench's reservation model hands
    out heads over the whole field), and the entry's block, page and t are the command's.
  - The entry array stays in flops: every cycle reads every entry at once (the block CAM
    compares a new command with all entries, the classification, the oldest-member
    choices, the abort, event and program-data matches and the CUT and credit logic), so
    it is not storage read one entry at a time. The selection reads it for one candidate
    only: the candidate's source (queue read, queue program, other queue entry, retry
    sequence, suspend or resume) is chosen first and the normal candidate made from the
    one entry and partner it names, so the array is multiplexed once, not once per kind.

* **Block CAM**: in the cycle after a command is accepted, its die engine compares it (from
  its insert register) with all of its entries (queued and in flight) and records a dependency on every older entry to the same
  block with an overlapping plane mask. Reset, read ID, read status, set and get features are
  die-wide and depend on, and are depended on by, everything of the die. A freed entry clears
  its column. An entry is eligible when its row is zero; rows never gain bits, so eligibility
  never goes back. The same compare fills the merge matrix: same kind (read or program),
  block, page, t and raw, both single-plane on different planes, and the reach matrix: the
  new row is its dependencies ORed with their reach rows (rows already held are closed, so
  one level of OR is the whole closure).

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

One reservation is outstanding at the buffer manager at a time, and only one the buffer
manager grants at once (see Liveness). A die asks for one read at a time: its oldest
eligible read, merged with its two-plane partner if one is queued (one chain for both tags,
plane 0 sectors first), while fewer than two of its reads (a merged pair counts once) hold
slots unissued, and only while the die could run it soon (idle, suspended, busy with a read,
or busy with a program or erase that may still be suspended). The read head is one die,
chosen round-robin, losers first: a die that asked in the class chosen from (with the
channel share's priority, or without when none with it asks) and was not chosen is marked
until it is chosen, and while a marked die asks in that class the choice is among the marked
ones. Plain round-robin passes a die for good when the set of asking dies changes from one
choice to the next (dies of another channel alternating with it as their priority comes and
goes, its pointer always left past it); with the marks a die is chosen within ``NUM_DIES``
of the choices in which it asks in the class (``a_rd_lost_first``). The head waits until its
count fits the free count and is dropped if the die stops asking.

Channel share (``idn_sched_share``): per channel, the slots reserved by its reads whose data
has not landed: the sector counts of its reads that hold slots and have not seen
``DATA_DONE``, less the sectors the channel landed (decode jobs taken, ``land_i``) since its
last read data output ended. A die's request has priority when the die holds no such read
itself and its channel's count plus the request is at most the channel's share,
``BUF_SECTORS / NUM_CH`` (48 slots datacenter). The read head is chosen among the dies with
priority when any asks, a head without priority is dropped when one with priority asks,
and a request without priority fits only while it leaves ``MAX_RD`` slots free (only when
the buffer holds at least four largest reads, so not in boot). So the next read of a
channel is reserved when the channel's remaining data output is about one array time long
(a two-plane page reserves when 16 sectors of the channel are still to land, about 4,400
cycles of data output at ``t = 40``), on a die that can start its array read at once, and
it finds slots. Without the share, slots go to the dies in round-robin order as they free,
whole pages to a few channels at a time, and reads reserved on a busy channel hold slots
while they wait for its bus.
A ready read whose die's next reservation is held back this way (no priority, does not
fit) does not wait for it to carry cache (the die sees the hold-back one cycle late: it
depends on the reservation unit and the share, and the candidate does not wait for them in
the same cycle). Reads and programs alternate when both fit. A granted program chain
becomes one ``idn_prog_fetch_t`` per tag. During a retry sequence a die asks for no read.

Program choice: each die offers its oldest queued program (``ent_prog_old_o`` of the die's
selection), if it is allowed to reserve (a program does not ask while it reaches, by the
reach matrix, a read without slots) or aborted (taken without a reservation at its turn and
cut). A die's programs therefore reserve in command order, and a program that holds quota
waits only for its die and channel, as before. A copyback is a member of the program order
of both its dies (Copyback, Reservation); while the oldest member of a die's order is a
copyback that cannot be granted, the die offers the program behind it instead: when that
member is a copyback read entry (the copyback is offered by its destination die), or a
copyback program entry whose read entry may not be reserved yet (``cb_wait_i``, registered
by the reservation unit from the die's ``prog_head_cb_o`` and the read entries' flags, two
cycles behind the entries), and the die's oldest queued program that is no copyback is
allowed to reserve and reaches (reach matrix) no member of the order, that program is the
die's offer (an aborted copyback at the head is offered, to be cut at its turn). So the
programs that are no copyback keep command order among themselves, same-block and
die-wide order hold (a program of a copyback's block, or behind a die-wide operation that
waits for the copyback, reaches the copyback's entry), and the copyback keeps its place: it
stays the oldest member until its own grant, and once it may be granted its destination
die offers it (after at most the two cycles of ``cb_wait_i``; a program chosen as head in
those cycles is dropped as stale once its die offers the copyback, unless it was granted at
once). Across the dies the reservation unit keeps,
per channel, the number of programs that hold slots and have not seen ``DATA_DONE``
(reserved, being fetched, ready, being built or issued: ``ent_prog_pend_o``, summed per die
and per channel in two registers), and per die whether a program or erase of it holds
slots or runs (``prog_act_o``, registered). While the port is free and the program of at
least one offering die fits the free count and the program room, a program head is chosen
into a register from the offers (registered too, each with whether it fitted the counts of
the cycle it was registered in; a die taken in the last two cycles is masked, since its take
acts on its entries one cycle later). The fit that opens a choice is therefore one cycle
older than the counts: the counts only grow between grants, and a head chosen in the cycle
after a grant on a fit that the grant has since made false waits until it fits the live
counts like any program, so no request exceeds them:

1. the die granted last, once, when that program had at most one plane's sectors and was
   not itself chosen by this rule, so two single-plane programs of a page reserve back to
   back and can be merged;
2. otherwise by rank, round-robin among the dies of the lowest rank: a die without an active
   program or erase, on a channel with 0, 1, or 2 or more counted programs (ranks 0 to 2),
   before a die with one (rank 3: a program reserved there waits for the die's page time
   and tPROG, while the channel's bus may have nothing to do); a die whose offer is a
   copyback whose source die has an active program or erase ranks 3 too (its read would
   wait there with its slots held against the quota; registered from the offer's registered
   copyback fields, a preference only, so rule 3 still takes it);
3. after every 15 programs taken, the next head instead round-robin over all offering dies
   with its own pointer, so a die whose program keeps offering is taken within
   ``16 * NUM_DIES`` program takes (512 in the datacenter configuration).

The head waits until it fits the free count and the program room, like the read head, and is
not overtaken by another program (a large program is not starved by small ones once it is
the head); it is dropped (and chosen again) when its entry stops being its die's oldest
queued program allowed to reserve. Choosing only once an offer fits makes the choice see the
channels as they are when a grant can follow: with a quota held full, the head is chosen
when a page's worth of slots has freed, not a page time earlier. So a channel's next page is
reserved and fetched about when its bus needs it, on a die that can take it, the program
analogue of the read share.

Reads overtaking an offer: the fit that opens a choice is one cycle old, so a read that fits
the live counts takes the port in the cycle a program's fit appears, and with reads asking
at every free port the free count may reach the program's count only in such cycles, each
read grant taking the slots the program waited for. So when an offer's registered fit is
seen while a read holds the port and no head is chosen, a flag is registered (cleared when a
head is loaded or no die offers), and while it is set the next choice opens on the offers
alone, whether or not they fit. The head is then in place at the next fit, and the last
grant being a read's, it takes that fit before the reads (reads and programs alternate when
both fit). So once a program is offered and fits the program room, at most three read grants
go before its grant when no read is larger than it: one taken at the port when it is
offered, one chosen in the cycle its fit appears, one in the cycle its head opens
(``sched_rsv_boot``, see Test).

Reads held for a program: reads smaller than the program may still reach the free count
first at every free port, and each read grant then takes the slots the program waits for.
So the reservation unit counts the read grants made while a program head or offer fits the
program room and no program is taken (the count clears at a program take, or when no head
or offer fits the room); at ``SCH_RD_OVT`` (eight) grants it holds the read head (no read
grant but a retry sequence's) until a program is taken, and the choice opens on the offers
that fit the program room alone. The slots in use drain without the port, so the head fits
and is taken (``a_hold_take``). A retry sequence's reservation is not held: the sequence
holds its die, and that die's programs may hold the quota the head waits for. So at most
eight read grants, and the retry sequences' reservations, go before the grant of a program
that fits the program room.

Why: with programs reserved in command order (an order FIFO of ``NUM_TAGS`` entries, which
this choice replaced), the quota filled with pages of channels that were busy for a long
time while other channels' buses had nothing to do. Measured with ``+trace_top`` in
``top_acc_prog_lat400_dc`` (twelve two-plane pages on each of the 32 dies, quota 352, AXI
latency 400 core cycles, before the change): every channel's bus was idle about 19% of the
run (84,700 to 105,300 cycles per channel in gaps of more than 600 cycles between its
program slot frees, out of about 540,000). Sampled every 50 cycles in those gaps, the
channel had a program queued but not reserved 75% of the time (the program room was below
one page, the quota full, in all 451 samples, one per 1,000 cycles, from cycle 90,000 to the
last reservation), a program reserved whose fetch had not finished 14%, and a fetched one
waiting for its die 11%. On average 11.9 programs held slots fetched or being written, 1.05
were being fetched and none waited for a DMA entry; the fetch to ``prog_ready`` took 1,634
cycles (median; 1,246 at the short latency of ``top_acc_prog_dc``, about 400 more), and a
page's data input about 9,100. The quota is enough when it goes where the buses need it: by
Little's law a channel that gets its next page one fetch time (about 1,650 cycles) before
its bus needs it holds on average 16 slots of the page being written plus 32 * 1,650 / 9,100
= 6 of the next, 22 per channel and about 175 for eight channels, well within 352; reserved
in command order they held about 340, unevenly (the command order of the test puts, for
example, the four dies of channel 0 back to back in its second page).

Measured with the choice (``+trace_top`` and the tests' figures): in
``top_acc_prog_lat400_dc`` every channel's bus is idle at most 20,325 cycles of 445,000 to
461,000 (0 to 4.4%, against 16 to 19%), each channel carries 3.67 to 3.80 bytes per cycle of
its 4, and the run takes 28.35 bytes per cycle from AXI over the whole run and 28.15 in the
steady window (23.30 and 22.56 with command order; target 24); ``top_acc_prog_dc`` takes
28.45 and 28.17 (24.83 and 24.54). The quota is still held full (the program room was below
one page in 337 of the 338 samples from the steady window's start to the last reservation):
what changed is where it goes. The reads outstanding in the steady window rose from 15.3 to
19.4 on average at 400 cycles of latency (limit 32).

A first form of the choice was measured and not kept: the channel's count alone as the
rank, and the head chosen only once the program room held a full two-plane page. The count
does not see a die in tPROG, so it reserved consecutive pages of one die, and in
``top_acc_prog_lat400_dc`` the buses then waited behind dies busy programming (1.29 million
channel-cycles of bus idle time with a fetched page waiting for its die, against 83,000
before; the run was stopped at cycle 543,000 with 318 of the 384 programs reserved, where
command order had finished at 541,072). Under a one-page quota the room condition let only
one small program hold slots at a time (``sched_pool_quota_dc`` took 1,247,258 cycles
against 470,491).

Dispatch
--------

Each die offers one candidate (registered, see Structure); the builder picks round-robin
over the dies whose channel output register is free, whose channel is not in reset and whose
sequencer context has room (``seq_room_i``: the die's pending register in the sequencer is
empty), a read first within a channel (among the dies with room). A die's room falls only
when an operation of it enters the sequencer, and the builder takes a die only while its
channel's output register is empty and builds one operation at a time, so the room seen at
the take still holds when the operation reaches the channel: an operation never waits in the
output register behind its own die (the die holds a running and a pending operation, e.g. a
cache read chain) while other dies of the channel could run.
Per die, in order:

1. Cache follower owed (the last operation had ``cache`` set): only an operation of that kind
   (a read waits up to 255 cycles for the next read being reserved, to carry cache itself).
2. Retry sequence active: its next operation once the die is quiet (no operation on it, none
   suspended, no follower owed, no read holding slots unissued); before that, reads that hold
   slots run (no cache) and a suspended operation is resumed.
3. Die busy: a ``SUSPEND`` when a read is ready and suspend is allowed (``susp_en``, the
   suspend and resume opcodes enabled, the operation ran ``susp_min_run`` cycles since issue
   or resume, fewer than ``susp_max`` suspends, not part of a cache chain).
4. Die suspended: ready reads one at a time (no cache), at most four per suspend; then
   ``RESUME`` when no read is reserved or being reserved.
5. Idle: the oldest ready read (when no other read of the die holds slots and one is being
   reserved, it waits up to 255 cycles so that it can carry cache); else, while the oldest
   eligible read is being reserved, nothing (reads first; bounded to 255 cycles); else the
   oldest ready program (merged with a ready partner; a program waits up to 255 cycles for a
   partner whose data is coming); else the oldest eligible erase or die-wide operation.
   Reads go first a bounded number of times: the die counts the reads it issues (saturating
   at ``SCH_RD_OVT`` = 8) while an operation of it that is no read (a ready program, an
   eligible erase or die-wide operation) is ready and fits the in-flight bound, and clears
   the count when such an operation is issued. When the count is at eight and one is ready,
   it is the die's turn: the die offers neither a read nor the wait for a read being
   reserved, but the oldest ready program (or its wait for a partner), else the oldest
   eligible erase or die-wide operation. A cache follower owed is still offered first, but
   at the turn no read gets ``cache`` and none waits to carry it, so one follower at most.
   The turn is a die state register, set from the count and the selection's ready flag of
   the previous cycle, so the candidate choice reads one flop for it; a turn one cycle old
   whose operation no longer fits holds the die's reads for that cycle only. Reads run
   during a suspend (rule 4) count too, without being held.
   Programs go before an erase a bounded number of times too: the die counts the programs it
   issues (saturating at ``SCH_PG_OVT`` = 4) while an eligible erase or die-wide operation
   waits or a read of it holds slots ready, and clears the count when an erase or die-wide
   operation is issued, or a program while none such waits. When the count is at four and
   one waits, it is the die's program turn (a die state register, like the turn): no program
   gets ``cache`` (rule 1 and the cache follower it owes included), and after the reads of
   rule 5 the oldest eligible erase or die-wide operation goes before the programs; while it
   does not fit the in-flight bound the die offers no program whose credit has not returned.

Cache policy: a read (program) gets ``cache`` only when another read of the die holds its
slots (another program of the die is ready, data encoded) and no retry sequence holds the
die; the next operation of the die is then of the same kind, and it can always be issued.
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
(re-issued). The sequencer reports the ``DATA_DONE`` of every read whose data output ran
before it flushes its dies (sequencer chapter, Timeout and channel reset), so ``DATA_DONE``
may come between ``TIMEOUT`` and ``RESET_DONE``. The rule for a read cut by the reset: one
whose ``DATA_DONE`` was seen is complete and never issued again (its sectors landed and the
DMA frees their slots as it delivers them, so they may already be in other chains); one
without it landed no sector, still owns every slot of its chain and is re-issued whole on
that chain. A retry re-read follows the same rule: with its ``DATA_DONE`` seen, the attempt
ends at ``RESET_DONE`` as on its ``OP_DONE`` (the die is held for the next request),
otherwise the level is set again and the re-read re-issued on its chain. Operations
accepted from the ``TIMEOUT`` cycle on are not interrupted. A read
(or retry re-read) whose own ``TIMEOUT`` arrives before its ``DATA_DONE`` timed out before
its data output (in its busy phase, or in the wait for its die inside its start job), so
none of its sectors landed and no client frees its chain: the die sends a
chain release (``res_rel_o``: head and count; a merged read's one chain once) to the buffer
manager, which walks and frees it. The same release follows a retry attempt whose set
features times out while the attempt still holds the chain of a re-read that an earlier
channel reset cut before its ``DATA_DONE``, or of a re-read whose chain was granted but which
was not yet issued (no sector of it landed in either case): the attempt ends there,
and the die's next attempt reserves its own chain. One register per die (one timeout per
die and channel reset); the dies' releases share one output register, round-robin.

Race order (documented): a die timeout in the same cycle as a suspend of that die's program:
the timeout wins. The program is the timed-out operation (or is cut by the reset), the suspend
becomes void (a later ``SUSPENDED`` with its tags no longer matches), and the waiting read is
dispatched after ``RESET_DONE``. A ``SUSPEND`` accepted after the program ended, or during the
reset, or whose program ends before the suspend command is sent, is expected to be dropped by
the sequencer (no event; the program's own ``OP_DONE`` ends it).

Retry sequences
---------------

The sequence of a die is ``idn_sched_retry``, instantiated in its die engine. A request is
queued for its die at the retry request port (see Structure and Liveness: the port never
holds a request), completed from the command store (block, page, t, raw) and handed to its
die, into a one-entry request register that is free while an attempt runs; further requests
of the die wait in its queue, never at the port, so requests of other dies go on. The die
waits until it is quiet, issues ``SET_FEAT`` (retry feature address,
``retry_tab[retry_idx]``) when the retry feature address is enabled, reserves
``popcount(sect_mask)`` slots, issues the read with ``retry = 1`` and the failed sectors
only, then holds the die exclusive until the next request. A ``done`` request issues
``SET_FEAT`` of ``retry_default`` exactly when its ``restore`` is set, whether or not the
address is enabled when the die takes it (the recovery engine's completion waits for the
restore exactly then, so the tag is never reused while an operation of it is on the die),
and ends exclusivity; a ``done`` without ``restore`` issues nothing, and while a retry
level that another tag's attempt set is not restored (that tag's done request will restore
it) the die stays held for the next request instead. A channel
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
and its credit returned. A queued program is cut at its turn in program order; any other
queued entry is marked in the abort cycle and cut in the next one, unless a take of the abort
cycle (not known to the die in that cycle, see Structure) acts on it then, in which case it
runs on like an entry that holds slots. A marked entry is offered no more. Entries holding or waiting for slots run on (the channel, codec and
DMA see the abort too); a read owed as a cache follower always holds its slots.

Copyback
--------

A command of kind ``COPYBACK`` (copyback chapter) is entered as two entries of its tag, both
with the ``cb`` flag: in the acceptance cycle the source die's insert register loads the
*read entry* (the command as it arrives, kind ``COPYBACK``: compared as a read, stored as
kind read, with the source block, page, plane mask and ``t``), inserted in the next cycle;
in that next cycle, in which the front end presents no command (asserted), the destination
die's insert register loads the *program entry* (kind program, the destination block, page
and ``t``; ``idn_sched`` registers the command and moves its destination into those
fields), inserted one cycle later. The loads are one multiplexer (registered select) of
``cmd_i`` and that register in front of the dies' insert registers. The program entry also
stores its read entry's die and entry index (``sdie``, ``sent``; the entry the source die's
insert takes in the cycle the program entry loads). The command store keeps the source and a copyback flag; a tag-indexed
head RAM (``NUM_TAGS`` words of ``IDN_SLOT_W`` bits, written at the copyback's grant) is
read with the same address and enable as the command store, so the retry request port
completes a copyback's retry request with its flag and chain head.

*Block CAM.* Both entries are compared with their die's entries at their insert as any
entry; the program entry's compare excludes the entry of its own tag (its read entry, when
source and destination are one die), and neither entry has merge bits.

*Entry states.* Read entry: ``QUEUED`` -> ``READY`` at the grant's done pulse (the chain
head; there is no ``RESV`` of its own: the copyback's outstanding request is its program
entry's ``RESV``) -> ``PRES`` -> ``ISSUED`` -> free on ``OP_DONE`` or ``TIMEOUT``, ready
again after a channel reset that cut it before its ``DATA_DONE``, or ``CUT`` at the
copyback's turn when aborted before the grant. Program entry: ``QUEUED`` -> ``RESV`` (taken
at its turn) -> ``CB_WAIT`` at the done pulse -> ``FETCH`` (with the pending fetch flag
``cbf`` and the outcome ``cbok``) on the recovery engine's outcome -> ``READY`` or ``CUT``
on ``prog_ready`` -> as a program. An abort of the tag in the acceptance cycle, in the read
entry's insert cycle or in the program entry's insert cycle marks both entries (each at its
insert, or as a queued entry once inserted; see Structure, Insert register).

*Reservation.* The copyback is a program of its destination die: that die offers it as its
oldest queued program (``ent_prog_old_o``, ``prog_old_cb_o``) with its read entry's die and
index (``prog_old_sdie_o``, ``prog_old_sent_o``: those of the oldest member of the program
order, also while the die offers a younger program past it, see Reservations), and the
source die flags its read entries that
may be reserved (``ent_cbr_ok_o``: queued, the oldest member of its die's program order
unless its program entry is on the same die, and eligible, also when aborted: its cut at the
copyback's turn then waits for that; a read reserved by the read class is eligible too, so
every ready read is, asserted). The program head keeps the read entry's die and index and is
live only while that flag holds, so the flags of both dies gate the head. The flag is looked
up among all entries of all dies from the head's registered die and index into a register
(``src_ok_q``), so a copyback head waits one cycle after its load for it and is dropped only
when it is known to be clear; the flag of the previous cycle is the flag of the current one
while the head is not taken, since a read entry's flag, once set, stays set until its own
copyback's turn (it is queued, eligible and the oldest of its die's program order, and only
that turn ends any of them; asserted at every take against the live flag); the destination
die's offer also includes the flag (from registered copies of each die's oldest-program
copyback fields and of the flags, one cycle old), since a head that cannot go live would be
dropped and, its die keeping its rank, chosen again at once, keeping every other die's
program from the port; the program choice of the reservation unit (ranks, the last die's
preference, the fair turn) is unchanged. At the response the done pulse goes to the
destination die (``prog_done``: the program entry to ``CB_WAIT``) and, by a compare of the
source die, to the source die with the read entry's index (``cbr_done``: ``READY`` with the
head), and the head is written to the head RAM instead of the fetch queue. An aborted
copyback head is cut at its turn: the program take with its drop flag to the destination die
and ``cbr_cut`` (registered in the source die, acting in the next cycle like the take) to
the source die. The read class never takes a copyback read: it is not among the die's queued
reads (``rd_queued``), not counted among the reads reserved ahead and never waited for by
dispatch rule 5.

*Read.* The read entry is dispatched as a read, reads first, and may be a cache read leader
or follower. It does not trigger a suspend, is not run while the die's program or erase is
suspended, and does not hold a suspended die from its ``RESUME``. Nor does it run while a
retry sequence holds its die (it may be granted during a sequence, in the program class, and
would run at the sequence's read level), except as the cache follower the die owes when a
sequence's request arrives (the sequence then starts from its idle state at the default
level and waits for the follower), and the sequence does not wait for it (its slots are
program-class slots, which the sequence's reservation never needs). It counts in its
channel's share only while issued without ``DATA_DONE``. Its own ``TIMEOUT`` before
``DATA_DONE`` sends no chain release: the chain is program class and is freed by the discard
fetch.

*Retry.* A retry request of a copyback tag carries the flag and the head from the head RAM:
the sequence takes the head as already reserved (no ``RT_RES``), re-reads the whole mask of
the request on that chain with ``retry = 1``, and sends no chain release on a timeout of the
re-read or of its set features.

*Outcome and fetch.* ``cb_i`` is registered and then compared with every entry of every die
(one program entry in ``CB_WAIT`` matches, asserted): it goes to ``FETCH`` with ``cbf`` set.
Each die offers its oldest entry with ``cbf`` from an offer register (index); a round-robin
over the dies takes one offer, and its take, registered in the die, clears ``cbf`` in the
next cycle (the die offers none in that cycle). The fetch sender (``idn_sched_pf``)
registers the grant, and in the next cycle loads the copyback fetch register from the
granted die's fields, which the die reads from the taken entry (its index registered at the
take; the entry is still in ``FETCH`` with ``cbf`` set and its fields unchanged, asserted),
so the multiplexer across the dies starts from registers, not from the arbiter; no other
offer is granted meanwhile. It completes from the command store (tag, raw, sector mask)
either the head of the granted programs' fetch queue or the copyback fetch register, in turn
when both wait. A copyback's
``idn_prog_fetch_t`` has the destination die, block, page and ``t``, the chain head,
``reenc = 1`` and ``discard = !ok``. ``prog_ready`` then acts as on any fetch.

Assertions
----------

Free entry on every insert; in-flight bound; takes only of offered requests; a take in
flight (registered, acting in the next cycle): nothing of its kind is offered or taken again
meanwhile, and the entries it names are still in the state they were offered in; a
registered offer (reservation or candidate) is still valid in every cycle it may be taken
(see Structure); an aborted queued entry is never offered; reservation response only when
outstanding; program take only of an allowed head; once a read took the port while a
program offer fitted, the next free port without a head opens a choice (``a_ovt_open``);
credit bound per die
(top); per-channel event queue never overflows; valid/ready stability of ``op_o``,
``rec_ev_o``, ``res_req_o``, ``res_rel_o``, ``prog_fetch_o`` and the fetch queue; the retry
request port: always ready, a tag at most once in the per-die lists (so no list overflows),
the hand-over only to a die whose request register is free, one-hot hand-over, the command
store request held until granted, no read of the next-pointer or request RAM whose data is
used meeting a write of its word, and against a simulation-only reference (per die its
listed requests in arrival order and its counted done requests): every hand-over is the
die's oldest listed request, whole, or one of its counted done requests (in order per die,
nothing lost, duplicated or invented), and a ready die with a request waiting gets one
within ``2 * NUM_DIES + 8`` cycles not counting the cycles the command store holds the
port's read; a read's ``DATA_DONE`` never after its own ``TIMEOUT`` and
its ``TIMEOUT`` never after its own ``DATA_DONE`` (per channel); one-hot builder take; the
request at the port fits the free count; the reach matrix holds the dependency matrix; in
the selection (``idn_sched_sel``): one-hot oldest choices, nothing offered while a build is
pending or in reset, an offered entry is ready, cache only with a follower that holds slots,
a die owing a follower offers only that kind, the in-flight bound of what is offered, a read
reservation names an eligible queued read with at most two reads reserved ahead, a program
allowed to reserve reaches no read without slots, at the die's turn (Dispatch, rule 5) no
read offered by an idle die but the cache follower owed, and that without ``cache``; the
overtaking count at most ``SCH_RD_OVT`` and the turn only at it (``idn_sched_dst``); at most
``SCH_RD_OVT + 2`` reads issued while an operation that is no read is ready, the die has no
program or erase active and no retry sequence, between two issues of operations that are no
read (``a_ovt_bound``, ``idn_sched_die``); the liveness bound per entry (see Liveness).
Copyback: ``cb_ready_o`` high; no command in the cycle after a copyback; every
outcome finds its program entry in ``CB_WAIT`` (one-hot); a program entry enters ``CB_WAIT``
only from its copyback's done pulse and in ``RESV``; no candidate entry in ``CB_WAIT`` (the
ready sets that give partners and cache followers hold no such entry by their definition,
not by a separate assertion); no merged copyback entry; the read class never offers a
copyback read, a suspended die or a retry sequence never runs one (except the cache
follower owed); every ready read is eligible; a read entry is cut or made ready only while
queued, cut only when aborted; a copyback head taken names its own read entry (same tag);
the retry sequence of a copyback never reserves; the copyback fetch offer is taken only when
offered and names an entry with its fetch pending, and the fields read in the cycle after its
take are of an entry still in ``FETCH`` with its fetch pending; a copyback head's registered
read-entry flag is the live flag at its take; the command store's read port grants one
client at a time, and every tag written or read is below ``NUM_TAGS``; the DMA answers only a fetch sent;
``CB_BOUND`` (see Liveness). No chain release of a copyback follows from the release logic
of the die and of the retry sequence, which exclude copyback entries; it has no assertion of
its own.

Formal proof
------------

``dv/formal/idn_sched_rtq.sby`` (``make formal``; a wrapper that instantiates the retry
request port in a small configuration: the boot configuration with two tags and two dies)
proves by property-directed reachability, for any input sequence under the port's rules, the
properties of the retry request port above: hand-over to one ready die, per-die order of the
listed requests with their fields (one bit of each request field besides the tag and the
flags is compared, since every bit takes the same RAM word and register; the command fields
are checked through the page field, which the command store model fills with the tag),
counted done requests, the wait bound, no RAM read meeting a write of its word, done counts
within range, the command store request held. Environment: a request names a tag with a
command and not in the cycle of a command of that tag; a tag has at most one listed request
outstanding (from the port until its die takes it) and a command reuses a tag only without
one; done requests without restore may come at any time, fewer than ``NUM_TAGS`` waiting;
a die's ready falls only when it takes a request; the command store grants only a request,
within two cycles. Two tags on three dies also passes (about 190 CPU-seconds, not run by
``make formal``); four tags on two dies does not close within ten minutes, so lists longer
than two tags are checked in simulation only.

Timing
------

The core clock period is 2,500 ps. A die's selection logic takes more than half of it at the
slow corner (its reservation count and its candidate are computed from the entry array), so
no choice across the dies starts from it in the same cycle: both offers are registered (see
Structure), and every choice across the dies starts from registers:

* Reservations: the registered offers, the channel share (a request against its channel's
  registered room), the read head, fit and class choice of the reservation unit, the take
  pulses, into the dies' take registers and records, the request register and the share's
  take history. The program head reads its entry's flags, shallow functions of the entry
  array and the reach matrix, from the head die.
* Dispatch: the registered candidates, the builder's die choice (a read first within a
  channel, round-robin), the take pulses, into the build register and the dies' records.
* CUT events: a die's CUT flag (one OR over its entry states), the event queue's
  round-robin, the cut take, into that die's entry array and block CAM columns. It is the
  one choice across the dies that still acts on the entries in its own cycle, and it starts
  one OR gate from the entry registers.
* Reservation responses: the done pulses depend on the port and registers only (decoded by
  compares, see Structure) and act on the entries and the block CAM in their cycle.

* The die's turn (Dispatch, rule 5): a die state register, set from the overtaking count
  and the selection's ready flag of the operations that are no read; the candidate choice
  reads it as one more input of an AND in each read branch, not the flag's logic. The
  program turn likewise: a register set from the program count and the selection's flag of
  a waiting erase, die-wide operation or read.
* Program head choice: the registered offers and their registered fits (the buffer
  manager's free count and program room arrive late in the cycle: a compare per die, the OR
  over the dies, the rank choice and the entry mux after them missed the period by 9.3 ps
  in ``make synth RUNS=dc_sched``), the ranks from registered counts, the round-robin, the
  head's entry mux, into the head register. The flag of a read that overtook an offer is a
  register, ORed with each die's registered fit (one gate per die) before the choice, and so
  is the hold of the read head for a program (a registered count; the hold is one more
  input of the grant's AND, with the head die's retry flag muxed beside its count).

Measured with ``make synth RUNS=dc_sched`` (the scheduler alone, hierarchical synthesis,
slow corner, 30% of the period outside the unit on every port): 762,724 cells, 8 macros,
area 96,557.6 square micrometers, WNS +334.2 ps, on a path from the event input
(``op_ev_i``) to a die's chain release register (30 cells). Between registers the worst
slack is +422.1 ps, from a die's entries through its selection (the cycle count of a wait)
to its own die state (OpenSTA on the same netlist and constraints, ``report_checks`` from
every register to every register). Before the selection made its candidate from one entry
read and the command store dropped the fields no reader uses, the same run gave 915,111
cells, 10 macros, WNS +311.1 ps and +532.7 ps between registers (the same kind of path);
the boot scheduler went from 150,071 to 124,244 cells (``make synth RUNS=boot``, per-unit
statistics).

With copyback, one run of ``make synth RUNS=dc_sched`` (same constraints) on a version whose
copyback read entry was inserted through a kind translation (copyback to read) in front of
the block CAM gave 917,650 cells, 6 macros, area 113,012.8 square micrometers and WNS
-253.3 ps, on a path from ``cmd_i`` to a die's merge matrix (13 cells); the copyback head
RAM took 13,909 cells (flops: 2,560 bits) and the die engines 765,561. The insert was then
changed so that only the insert multiplexer (registered select) lay between ``cmd_i`` and
the compares; that version gave 931,478 cells, 6 macros, area 114,519.2 and WNS -295.5 ps,
from ``cmd_i[182]`` to ``g_die[1].u_die/u_cam/reach_o[64]`` (16 cells): the multiplexer
drove the block CAM compares of all 32 die engines, each compare of all twelve entries,
from an input that has 70% of the period.

Since then, three registers take cross-die choices and wide fan-outs out of single cycles:

* Insert: each die engine registers the command of its die (Structure, Insert register), so
  ``cmd_i`` and the insert multiplexer reach only the 32 insert registers (a compare of the
  die per register's enable), and the block CAM compares, the matrix rows and the entry
  write start from the die's own register. One cycle more insert latency.
* Copyback program head: the read entry's flag, a lookup among all entries of all dies, is
  registered (Copyback, Reservation), so the head's take does not wait for the source die's
  selection and a 384-to-1 multiplexer in its cycle. A copyback head waits one cycle more.
* Copyback fetch offer: the round-robin grant over the dies is registered and the granted
  die's fields are loaded in the next cycle (Copyback, Outcome and fetch), so the 32-to-1
  multiplexer of the offers no longer follows the arbiter in one cycle. A copyback fetch is
  sent one cycle later.

Not measured yet: one run of ``make synth RUNS=dc_sched`` on the version with these three
registers (before the split of the die engine and the top into their parts, which does not
change the logic) had not finished its synthesis after more than 90 minutes on a shared
machine, against 51 minutes for the run above, and a second run on the split version was
stopped unfinished; so the slack of this version is not known, and the figures above are of
earlier versions. The target is the 400 MHz core clock (WNS not negative).

Test
----

``dv/sched/tb_idn_sched`` (plusargs select the mode; tests ``sched_*`` in both configurations):
random commands to every die against credits, colliding on four blocks and pages, often with
their two-plane partner; a channel model per channel (random latency and back-pressure,
suspend and resume, injected timeouts that reset the channel and drop what it held); models of
the reservation port and DMA; a recovery-side model that runs retry sequences. The scoreboard
checks same-block order at every dispatch, merge fields, reservation before dispatch (count
and ownership of the chain), program data ready, retry table values and that ordinary
operations never run at a retry level (a retry re-read accepted while its channel is in reset
may run at the default level, see Known limits), failed fetches (``+ferr_pm``: the program is cut,
never issued, and its credit returned), suspend only when enabled, no second operation to a
busy die except a cache follower or a read of a suspended die, credits, one outcome per
command and the forwarding of every event. A directed phase checks read priority with and
without suspend; one test resets the block under traffic; every test has a cycle watchdog.
The liveness rule (see Liveness) is checked in every test against a bound derived for the
kind of the test from the configuration, the models' settings and the program choice
(``idn_sched_tb_pkg``, ``live_bound``): the die engines count each entry's wait (their own
assertion is built with the largest bound of the configuration, ``LIVE_BOUND``), and the
bench checks every counter against the bound of its test, which it prints at the end with
the longest wait seen. The derivation:

* Grants ahead. A die offers only its oldest queued program, and an offering die is taken
  within ``16 * NUM_DIES`` program takes (Reservations, rule 3). An entry waits for the
  older programs of its die (program order, block order, die-wide operations), at most the
  ``DIE_Q_DEPTH`` queued ones including itself, so at most ``DIE_Q_DEPTH * 16 * NUM_DIES``
  grants go before it (4,096 datacenter, 512 boot). In a test with copybacks a die's program
  order also holds copyback read entries, granted with their program entries in the
  destination die's order (Copyback, Reservation), so the entries waited for run across the
  dies: at most every older command (``NUM_TAGS``, or all queue entries if fewer: 256
  datacenter, 16 boot), each within ``16 * NUM_DIES`` takes of the one it waits for, and
  one more for each, the program that its die may offer past a copyback in the two cycles
  of ``cb_wait_i`` (131,328 and 1,040 grants).
* Time per grant. A program holds its slots from its grant to its ``OP_DONE``: its fetch
  (150 cycles at most in the DMA model), the erase that may run on its die (4,500), its
  array time (3,000) and the channel time of an operation (100), 7,750 cycles. A copyback
  holds them from its grant to its program's ``OP_DONE``: the source die's wait (an erase),
  its read attempts, the re-encode, the destination die's wait, the program's array time and
  the channel time, 14,760 cycles (NAND test plan, Die scheduler bench: copyback); a test
  with copybacks counts the longer. Grants wait only for the program room: at a quota of
  ``q`` slots (the register value, at most ``BUF_SECTORS - MAX_RD``) at least
  ``q / MAX_RD`` programs hold slots at once, so the grants take ``ceil(grants / (q /
  MAX_RD))`` grant times; a test without the slot pool model grants without waiting for
  slots and is bounded alike.
* Then its own die: the die's other entries one after the other (``DIE_Q_DEPTH + SCH_INFL``
  = 12), before each of them and itself at most six programs that overtake a waiting erase
  or die-wide operation, and before each of those operations at most ten reads that
  overtake a ready operation that is no read (see Liveness; the bench's suspend windows,
  four reads per suspend and ``susp_max`` = 2, hold fewer), each at most an erase and the
  channel time: 12 * 7 * 11 * 4,600 = 4,250,400 cycles.

The bounds: datacenter without copybacks 9,543,650 cycles at the default quota (192 slots,
six pages) and 35,994,400 at a quota of one two-plane page (``sched_pool_quota_dc``,
``sched_dl1_dc``, ``sched_dl2_dc``); with copybacks 327,317,280 at the default quota and
1,942,651,680 at one page (``sched_cb_dir_dc``, ``sched_cb_quota_dc``, ``sched_cb_dl_dc``);
boot (default quota one page) 8,218,400 without and 19,600,800 with copybacks. The cycle
watchdog of a test is 500,000 cycles above its bound (at least 3,000,000). The read
reservations an entry may wait for are not counted: their slots drain within a read's data
output, as in the argument of Liveness. These are worst cases of the choice's fairness rule,
far above the waits the tests reach (see Known limits). Measured with the bound of
command-order reservations (before the program choice) in ``sched_pool_quota_dc`` (470,491
cycles): the longest wait to a first issue was 126,319 cycles, behind 140 program grants; a
planted stall (a program that never reserves, on a copy) fired the assertion then. With the
bounds per kind (this version, datacenter, ``make test`` runs of the tests named): the
longest entry wait is 112,310 cycles in ``sched_dl2_dc`` and 89,104 in ``sched_dl1_dc``
(bound 31,799,200), and 11,260 to 44,655 cycles in the datacenter tests at the default
quota that ran (bound 5,348,450). The planted stall was not run again with these bounds.
The channel model fails a cache operation whose follower does not reach it
within 20,000 cycles; the recovery model fails a retry request held at the port for a
single cycle (the port queues every request for its die), records each request's wait and
sets ``restore`` in a done request as the recovery engine does (a retry level of the tag
was set, or the retry feature address is enabled; without it the command completes at
once).

``sched_hot_dc``, ``sched_hot_boot`` and ``sched_hot_susp_boot`` (``+hot``, the last with
suspend) run a directed phase before random traffic: five reads of die 0 (two sectors each,
over four blocks) are kept in flight, each posted again as one completes; after 2,000
cycles three two-sector programs of three other blocks of the die are posted, then an erase
and two more programs. For each of them, the reads of the die issued between its becoming
ready (a program's data in the buffer, an erase accepted) and its issue must be at most ten
per operation that is no read issued on the die meanwhile, plus four per suspend (Liveness),
and each round must end within 60,000 cycles while the reads keep coming. Measured
(``make test`` runs): in ``sched_hot_boot`` round 0 ends 1,871 cycles after its programs are
posted, with 8 reads of the die issued meanwhile, and round 1 after 17,914 cycles with 19
(the erase and the programs run without suspend); ``sched_hot_susp_boot`` 1,376 and 14,726
cycles (8 and 16 reads), ``sched_hot_dc`` 1,674 and 14,448 (8 and 16). On the design before the turn both boot tests fail in round 0: 11 reads of the die
were issued while a program was ready and no other operation was issued.

``sched_rsv_boot`` (``+rsv``, slot pool on) runs a directed phase before random traffic:
six one-plane reads of a full plane are kept in flight on each of die 0 and the first die
of channel 1 (each posted again as one completes), so the 16 slots are in reads' chains and
the free count reaches a read's count only as a chain frees; four rounds, once no
program-class slot is held, each post one command of a full plane to the die of channel 1
(two programs, then two copybacks from die 0). From four cycles after its acceptance to its
program-class grant at most three read grants may go (Reservations, reads overtaking an
offer), and the grant must come within 20,000 cycles. Boot only: two dies' reads do not
fill the datacenter buffer. Measured (the test runner as ``make test`` runs it, without
coverage): 1, 1, 1 and 2 read grants before the grants of the four rounds; on the design
before the flag it fails in round 0 (4 read grants).

Four knobs of the models serve the next two phases: ``+t_rd`` and ``+t_pg`` fix a read's and
a program's time in the channel model (cycles); ``+free_gap`` frees a read's slots one by
one, that many cycles apart (the DMA delivers a read's sectors one at a time and the buffer
manager takes one free per cycle), so the free count climbs a slot at a time; with
``+seq_room`` a die's sequencer room also falls while the channel model holds an operation of
the die behind the running one (the sequencer's pending register), so a cache chain is fed
one follower at a time as on the channel. ``+cache_pg=0`` disables the cache program opcode.

``sched_pgstarve_boot`` (``+pgstarve``, slot pool on, program quota 8, ``+t_rd=400``,
``+t_pg=800``, ``+free_gap=32``, ``+seq_room``) runs a directed phase before random traffic:
three one-plane reads of a full page (four sectors) of each of the four dies are kept in
flight, each posted again as one completes; after 3,000 cycles one two-plane program of a
full page (eight sectors, one command) is posted to die 1, so the free count reaches every
read's count before the program's. From its acceptance to its program-class grant at most
``NUM_DIES * SCH_RD_OVT`` = 32 read grants may go (each die's reads at most ``SCH_RD_OVT``
times ahead, as at the die), and its ``OP_DONE`` must come within 48,778 cycles of its
acceptance (Liveness: reads do not keep a program from the port): the 32 read grants and the
drain of the chains held to its count, 33 grant times of 1,256 cycles (two reads' die,
channel and slot free time, 2 * (400 + 100 + 4 * 32): a read holding slots is at most
second in its die's line), its fetch (150), at most ten reads of die 1 before it on the die
(628 each; Dispatch, rule 5) and its own 900. Then at least eight reads must complete within
5,024 cycles of its ``OP_DONE``. ``sched_pgstarve_dc`` (``make test-long``) runs the same
phase in the datacenter configuration (32 dies, 16-sector reads, a 32-sector program,
``+free_gap=16``; bound 397,194 cycles).

``sched_erstarve_boot`` and ``sched_erstarve_dc`` (``+erstarve=1``, ``+cache_pg=0``), and
``sched_erstarve_cache_boot`` and ``sched_erstarve_cache_dc`` (cache programs on), run a
directed phase before random traffic (slot pool on, ``+t_pg=800``, ``+seq_room``) on die 0
of channel 1: page 0 of blocks 720 and 721 is programmed, then single-plane two-sector
programs of the die are kept in flight (pages in order over blocks 700 to 703, the blocks in
turn), each posted again as one completes: three, or four with cache programs so that a
follower is ready whenever the die's pending register frees (the phase requires four
programs of the die in a row with ``cache`` before it goes on). After 3,000 cycles an erase
of block 720 is posted. It must be issued within ``(h + 10) * 900`` cycles of its acceptance
(Liveness: every queue entry is issued): ``h`` programs issued before it still on the die
(the running one, and in a cache chain the one pending behind it), then at most ten more,
the bound Dispatch, rule 5 gives the reads before a ready operation of another kind, each a
program's 800 cycles and the channel time (100): 9,900 cycles, 10,800 with cache programs.
Then at least four programs must complete within 9,100 cycles of its issue (the erase's
4,600 and five program times). ``sched_rdstarve_cache_boot`` and ``sched_rdstarve_cache_dc``
(``+erstarve=2``, cache programs on, ``+t_rd=400``) post a read of page 0 of block 720 (two
sectors) instead: it must be issued within 11,055 cycles (the same 10,800 and the 255
cycles a read waits for its reservation), and at least four programs must complete within
5,000 cycles of its issue. Run with cache programs off, the read phase passes (the read is issued 300 cycles after its
acceptance in boot, 375 in the datacenter configuration), and so does the program phase with
a one-plane program (``+pgstarve=2``: reserved after one read grant), which checks the
phases' own measurements.

``sched_rtdir_dc`` and ``sched_rtdir_boot`` (``+rtdir``) run a directed retry phase before
random traffic with retries: a read retried with the retry feature address disabled, whose
done request without ``restore`` goes to the port as the address is enabled again (no
``SET_FEAT`` may be issued for it); a read retried with the address enabled, whose done
request with ``restore`` goes to the port as the address is disabled (the restore must be
issued, and the command completes at its end); then five failing reads of die 0 and one
each of dies 1 and 2, whose seven retry requests reach the port back to back, die 0's
first: every request must be taken without a cycle's wait, and the requests of dies 1 and
2 must start on their dies (first ``SET_FEAT``) before die 0's second attempt starts
(measured: dies 1 and 2 start 18 and 24 cycles after the burst, die 0's second attempt
after 104, datacenter; 19, 20 and 143, boot; every request's wait at the port is zero).
Checked on copies with planted bugs: the former restore condition (restore also when the
address is enabled now) fails ``sched_rtdir_boot`` (an operation issued for a completed
command), the former port (one request at a time, held while the die's register is full)
fails it (a request held at the port), and a program that never reserves fires the
liveness assertion in ``sched_pool_quota_boot`` after 303,200 cycles and in
``sched_pool_quota_dc`` after 2,039,200 (at cycle 2,112,104; the program grants stop between
cycles 120,000 and 140,000).

With ``+pool=1`` the reservation model is the slot pool of the buffer manager chapter:
``BUF_SECTORS`` slots, the program quota in force (register value limited to
``BUF_SECTORS - MAX_RD``), ``buf_free_i`` and ``buf_prog_room_i`` driven from it. It fails a
request presented that does not fit (the port must never hold one), frees a read's chain at
its ``DATA_DONE`` and a program's at its end, cut or failed fetch, accepts a release only for
the whole chain of a read that timed out, or for one chain of a retry attempt ended by a set
features timeout before its re-read (Known limits), and at the end of the test requires every slot
back (no leak). Tests ``sched_pool_*`` run it with random traffic (``quota``: the quota at one
two-plane page; ``all``: suspend, retry, timeouts, aborts and failed fetches; ``tmo``:
timeouts, so releases; ``retry``: many retry sequences). ``sched_dl1`` and ``sched_dl2`` are
the two deadlock scenarios of the random top-level runs, directed on dies 0 and 1 with the
quota at one two-plane page and suspend off: (1) a program of die 0 holds the quota behind an
erase, a two-plane program of die 1 waits for quota, two reads of die 0 follow; (2) a read,
a read status and a program of die 0 behind an erase, then a two-plane program of die 1: the
program of die 0 must not reserve while the erase runs (it reaches the read through the read
status). Both must complete within 40,000 cycles.

The channel model reports the end of each read's data output to the scoreboard and to the
DMA model, which frees the chain then (as the DMA does once the sectors are delivered),
whether or not the scheduler saw the ``DATA_DONE``; on a timeout it keeps the ``DATA_DONE``
of such reads and sends them before ``RESET_DONE``, as the sequencer does. The scoreboard
fails a read, or a retry re-read of the same attempt, issued again after its data output
ran. ``sched_land_dc`` and ``sched_land_boot`` (``+land_tmo``, slot pool on, retries) end
a read's data output, in 40% of the cases where another operation of its channel is running,
just after that operation timed out, so the ``DATA_DONE`` follows the ``TIMEOUT``, and
require such reads to end at the reset.

Known limits
------------

* Same-block order is kept up to a read's ``OP_DONE``; its retry re-reads run later and are
  not ordered against operations to that block dispatched in between.
* The re-issue rule after a channel reset relies on the sequencer reporting the
  ``DATA_DONE`` of every read whose data output ran before it flushes (a data output is one
  bus job, which the reset lets finish); the scheduler cannot see how far a data output got
  otherwise.
* The chain release assumes a read times out only before its data output, so none of its
  sectors landed. It holds: the sequencer times out only waits for the die, the busy phase
  after a start job and the wait for R/B# inside a start job (after a two-plane read's
  first 32h, in a cache read's 31h start, and in a start inserted into another die's data
  output), and both come before the read's data output; a data output job is never timed
  out (sequencer chapter, Timeout and channel reset). The assumption is checked at the
  sequencer boundary (assertions in ``idn_sched``, per channel): a read's
  ``DATA_DONE`` never follows its own ``TIMEOUT`` before the ``RESET_DONE``, and a read's
  ``TIMEOUT`` never follows its own ``DATA_DONE``.
* A retry re-read that is in the channel's output register when the channel times out (or is
  accepted in the ``TIMEOUT`` cycle) is accepted and run by the channel after the reset, at
  the default read level (the recovery engine then sees the attempt fail and may retry).
* A retry request waits in its die's queue for the die's earlier requests: a die runs one
  attempt at a time.
* A retry attempt whose re-read's chain was granted and whose channel then timed out (on
  another die's operation) before the re-read was issued sets its level again after the
  reset; when that set features times out too, the attempt ends and the die releases the
  chain, which no operation carried (seen in ``sched_land_dc``). The bench cannot see which
  die a read-class grant goes to, so its slot-pool model accepts exactly one such release
  per attempt ended by a set features timeout before its re-read: a read-class chain still
  held, of the attempt's sector count, granted since the attempt's request was taken and
  never used by an operation; a chain so released no longer counts as a reservation, so a
  wrong release is caught when the chain is used again or by the end-of-test leak check,
  not at the release port.
* The liveness bounds of the bench (Test) are worst cases of the program choice's fairness
  rule and of the copyback chains across dies, tens to thousands of times the longest waits
  the tests reach (measured in ``sched_pool_quota_dc`` with the choice: 409,456 cycles for a
  program to its first issue, behind 386 program grants, and 233,664 for a read, against a
  bound of 31,799,200). A stall is therefore reported by the liveness check only after that
  many cycles, and in the datacenter copyback tests the test runner's wall-clock limit ends
  a stalled run before the check or the cycle watchdog fires (a time-out is a failure).

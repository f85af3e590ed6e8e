Buffer manager
==============

The buffer manager (``idn_buf``) holds every sector on its way between the NAND channels,
the codec and host memory. It contains the banked sector SRAM with its client arbiters
(``idn_buf_banks``) and the slot allocator (``idn_buf_alloc``: free list, reservations,
slot chains, next-slot lookups, frees). Ports and handshakes are those of the interface
chapter (buffer client port; buffer reservation and slot chains; unit ports).

Liveness
--------

The buffer manager's part of the scheduler's liveness argument (die scheduler chapter,
Liveness): the resources are the reservation port, the free slots and the program quota.
The port's head waits only for slots; slots are freed by the channels (program data read
into the PHY adapter for the die),
the DMA (read data written, failed fetches), the recovery engine (sectors not delivered) and
chain releases, none of which waits for the port. The quota in force is
``min(prog_quota, BUF_SECTORS - MAX_RD)``, ``MAX_RD`` the largest read reservation (two planes
of a full page: 32 slots datacenter, 8 boot), so the slots programs may hold always leave
room for any read; ``BUF_SECTORS >= 2 * MAX_RD`` is checked at elaboration. The scheduler
presents a request only when it fits ``free_count_o`` and ``prog_room_o`` (quota in force
minus the program-held count), so the port never holds a request it cannot grant at once.

Sector SRAM
-----------

Words are ``AXI_DW`` bits. A slot holds ``idn_slot_words(CFG)`` words (19 datacenter, 67
boot); ``BUF_SECTORS`` slots (384, 16). Word ``w`` of slot ``s`` has the linear address
``a = s * SLOT_WORDS + w``. The bank is the low ``log2(BUF_BANKS)`` bits of ``a`` and the
row inside the bank the remaining bits, so consecutive words of a slot are in consecutive
banks and a client streaming a sector rotates over all banks. ``BUF_SECTORS * SLOT_WORDS``
is a multiple of ``BUF_BANKS`` in both configurations (checked at elaboration), so no row
is wasted: 4 banks of 1,824 x 512 bits (datacenter), 2 banks of 536 x 64 bits (boot). Each
bank is one ``idn_ram_sp``.

The low bits of a product depend only on the low bits of its factors, so the bank index is
a two-bit multiply-add of the low bits of slot and word and is ready early; the row (a
constant multiply, i.e. shifts and adds, plus the word) is formed per client in parallel
with the arbitration and selected by the grant.

Pipeline of a client access:

=======  ==========================================================================
Cycle    Action
=======  ==========================================================================
c        request valid; per-bank round-robin grant; ``req_ready_o`` = grant
c+1      bank access register drives the RAM (row, write enable, data, client)
c+2      RAM read data; matched to its client by the registered client index
c+3      per-client response register: ``rsp_valid_o`` and ``rsp_o``
=======  ==========================================================================

Every read has the same latency (3 cycles after the grant), and a client has one request
port, so its responses return in request order. A write granted in cycle ``c`` is written
in ``c+1``; any read granted later to the same bank is performed later, so it sees the
write. Each bank has its own round-robin arbiter (the common ``idn_rr_arb``, every grant
acknowledged at once since the grant is the client's ready) over all
``N_CLI = NUM_CH + NUM_LANES + 3`` clients: the priority moves past each winner, so a
client holding a request is granted within ``N_CLI`` grants of that bank. The steady-state
demand at the full read rate is about 1.5 words per cycle against ``BUF_BANKS`` words per
cycle available.

Slot allocator
--------------

*Free list.* A FIFO of slot indices in an ``idn_ram_tp`` (384 x 9 bits datacenter), with
read and write pointers that wrap at ``BUF_SECTORS`` and a free count. After reset a
counter pushes slots ``0 .. BUF_SECTORS-1``, one per cycle; until it is done
``res_req_ready_o`` and ``free_ready_o`` stay low and ``free_count_o`` and ``prog_room_o``
read zero; ``free_count_o`` reads ``BUF_SECTORS`` when it is done (384 cycles datacenter,
16 boot).

*Reservations.* The request at the reservation port is the head of the queue of
reservations; it is granted whole when the free count holds ``count`` slots and, for a
program, the program-held count plus ``count`` is at most the quota in force
(``ctl_i.prog_quota`` limited to ``BUF_SECTORS - MAX_RD``). ``prog_room_o`` is the quota in
force minus the program-held count (zero when negative), a level beside ``free_count_o``. While it
waits, ``res_req_ready_o`` is low, so no later request passes it: arrival order holds and
a large request is not starved by small ones. The grant subtracts ``count`` from the free
count at once (and adds it to the program-held count). From the grant cycle the allocator
pops one slot per cycle; each popped slot is written into the next-slot table entry of
the previous one (the first becomes the head). The response (head slot) is valid the cycle
after the last link was written, ``count + 1`` cycles after the grant, and the next
reservation is accepted after the response is taken. The next-slot entry of the last slot
of a chain is not written; a client knows the length of its chain.

*Frees.* ``NUM_CH + 2`` free ports (channels, DMA, recovery engine) and the release walker
share one round-robin arbiter (``idn_rr_arb``); the winner is registered and pushed into the
free list in the next cycle, and counted in the free count at the same time. A free with
``prog`` set decrements the program-held count, so the count is the slots reserved by
programs whose data has not yet been read out for the die (a page's count falls sector by
sector during its data input). Throughput one free per cycle.

*Chain releases.* ``rel_i`` (head slot and count, valid/ready, one at a time) frees a whole
read chain that no client frees (a read that timed out before its data came out). The walker
reads the link of the current slot through the lookup arbiter (as one more requester) while
the slot is still held, so the link cannot have been rewritten, then frees the slot through
the free arbiter; the last slot has no link. About four cycles per slot.

*Next-slot lookups.* The table is an ``idn_ram_tp`` (one write port for the chain build,
one read port). ``NUM_CH + 1`` lookup ports (channels, DMA) and the release walker share one
round-robin arbiter;
the table is read in the grant cycle and the result registered, so a lookup returns two
cycles after its grant on the requesting port's ``nxt_rsp_valid_o``. One lookup per cycle
is far above the demand (one per sector per client).

Hazards: a slot popped in cycle ``c`` was counted in the free count before the grant, so
its free-list entry was written at least one cycle earlier. The chain table entries being
written belong to a chain no client has yet; a client looks up only slots of chains it was
given.

Assertions
----------

Concurrent SVA at the end of each module: valid/ready stability of every client, lookup,
free and reservation port; slot and word range of every request; one-hot per-bank grants
and at most one bank answering a client per cycle; reservation count in range; free count
never above ``BUF_SECTORS`` and no program free with no program slot held; program-held
count within ``BUF_SECTORS - MAX_RD``; release requests stable and in range; with a
simulation-only ownership bitmap, no slot popped that is not in the free list and no slot
pushed that is already in it (double free); no reservation or free accepted before the
free list is initialized, and the free count complete when it is. Against simulation-only
reference counts of the slots reserved and not yet freed: the free count is conserved
(``BUF_SECTORS`` minus the slots reserved minus the free granted in the last cycle, not yet
counted) and the program-held count likewise; the request at the port is granted exactly
when it fits (initialized, no reservation in progress, the count within the free slots and,
for a program, within the quota in force), so a fitting head is never held and grants follow
the arrival order; ``count`` pops, one per cycle from the grant, and the response
``count + 1`` cycles after it; the free-list pointers span the free count plus the pops
still to issue, and the free-list RAM never reads the word it writes.

Formal proof
------------

``dv/formal/idn_buf_alloc.sby`` (``make formal``; a wrapper that instantiates the allocator
in a small configuration: the boot configuration with ``BUF_SECTORS`` of 4 and of 5, one
plane of two sectors, so ``MAX_RD = 2``; two free ports, one lookup port). Lookups and chain
releases are idle in the proof (the release walker is covered by ``buf_release`` only). The
environment keeps the port rules: a waiting request or free holds its value, counts are 1 to
``BUF_SECTORS``, the quota register is free and may change in any cycle.

* ``s4`` and ``s5`` (full proofs, property-directed reachability): the environment frees any
  slot index, no more at the ports than the slots it holds (programs likewise). Proved: the
  conservation of the free and program-held counts, the grant exactly when the request fits
  (all its slots free, quota), the pops and the response time, the free-list pointers
  against the counts and no read of the word being written, nothing accepted before the
  free list is initialized, the program-held count within ``BUF_SECTORS - MAX_RD``. The
  same properties are the assertions above.
* ``s4_slots``: the environment frees the very slots it was given (a slot reserved, its
  response taken, not yet freed, one port at a time, ``prog`` as reserved), and the slot
  checks run (full proof, PDR): every popped slot is in the free list (reference bitmap),
  the response names the first slot popped, the slots in the free list number the free
  count plus the pops due. The count checks are not repeated there: the environment of
  ``s4`` includes every behaviour of this one.

Verification
------------

``dv/buf/tb_idn_buf`` (class-based: scoreboard of owned slots, reservation/lookup/free
agent, client agent, test) runs six tests in both configurations, each ending with the
free-list integrity check (every slot free, then reserved again as chains that together
hold each slot exactly once):

* ``buf_fair``: a large reservation waits at the head while only two slots are free and
  small requests queue behind it; slots are freed one at a time; the large one must be
  granted within 12 cycles of fitting and before every small one.
* ``buf_quota``: random program and read traffic against a quota, then the quota full: a
  program request and a read request queued behind it must both wait 100 cycles and go
  once a program slot is freed.
* ``buf_random``: one owner per lookup port reserves, walks, holds and frees random chains
  (reads and programs) through random free ports.
* ``buf_banks``: every client port at once writes and reads its own slots with random
  idle cycles and streaming, checking data, the 3-cycle latency and order, with
  reservation traffic at the same time.
* ``buf_reset``: reset asserted between clock edges under reservation and client traffic,
  then initialization, random traffic and the integrity check.
* ``buf_release``: a register quota of every slot gives ``prog_room_o`` of
  ``BUF_SECTORS - MAX_RD``; programs fill it (room zero), a read of ``MAX_RD`` is still
  granted at once, a further program waits 50 cycles and goes once a program slot is freed;
  then chains of every length 1 to ``MAX_RD`` are released through the release port, the
  free count must grow by the chain length within 8 cycles per slot, and the integrity check
  finds every slot once.

The scoreboard fails a grant beyond the free slots or the quota, a slot handed out twice,
a free of a slot not held, a reservation that fits the model for 12 cycles without a
grant, a lookup latency other than 2 and any read data, latency or order mismatch. Its quota
model is the quota in force (the register value limited to ``BUF_SECTORS - MAX_RD``). Every
test has a cycle watchdog. The quota check was confirmed to fail on a copy of the
allocator with the quota term removed from the grant condition.

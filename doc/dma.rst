DMA
===

The DMA (``idn_dma``) moves sector data between host memory and the buffer: program data
from host memory into the reserved slot chains (``idn_dma_prog``), and delivered read
sectors from their slots to host memory (``idn_dma_dlv``). The top shares the scatter-list
lookup port of the front end and the slot free port between the two paths and merges their
events to the recovery engine. Ports are those of the interface chapter (unit ports:
idn_dma), with ``prog_ready_err_o`` beside ``prog_ready_tag_o``/``prog_ready_valid_o``.

=========================  ==============================================================
Module                     Function
=========================  ==============================================================
``idn_dma``                shared ports: scatter-list arbiter and response routing, event
                           and slot-free arbiters
``idn_dma_prog``           program path: entry order FIFO, landing input (AXI read data
                           and fill beats), next-slot lookup port shared by issuer and
                           chain free
``idn_dma_prog_ent``       program entries, completion by tag, retire, events,
                           ``prog_ready``, release hold
``idn_dma_prog_iss``       program issuer: scatter list, chain walk, AXI read pieces
``idn_dma_prog_sec``       sector entries: read data into slots, encode job register
``idn_dma_prog_free``      chain free of a failed or aborted fetch
``idn_dma_prog_xstr``      XOR stream 0: copies of accumulating programs' words, credits
``idn_dma_prog_xfill``     XOR parity fill: context read-out beats into parity slots
``idn_dma_dlv``            delivery entries, write responses, errors, slot frees, events
``idn_dma_dlv_iss``        delivery issuer: scatter list, AXI write pieces, data jobs
``idn_dma_dlv_wdat``       write data: buffer reads (credited) or all-ones beats
``idn_dma_sgl``            scatter-list position lookup (both issuers)
``idn_dma_stop``           per-tag stop state: abort or first write error until the release
``idn_dma_sec_size``       words, 64-byte units and last-word strobes of a sector (ECC or
                           raw ``A(t)``)
=========================  ==============================================================

*Sector indices.* Sector masks use bit ``16p + i`` for sector ``i`` of plane ``p``; the
sector index of encode jobs, address tags, deliveries and events is dense, ``p * SPP + i``
(interface chapter, buffer reservation and slot chains). The program issuer converts the
bit index it walks to the dense index of the encode job and its address tag; the delivery
issuer converts the delivery's dense index back to its mask bit for the ordinal. In the
datacenter configuration (``SPP = 16``) the two coincide; in the boot configuration
(``SPP = 4``) they differ for plane 1.

Scatter-list position (``idn_dma_sgl``)
---------------------------------------

A path loads the ``idn_sgl_t`` of its tag (the command's own sector mask and eight segments;
the entry also carries the command's XOR control byte, ``xctl``, which the delivery issuer
reads for the XOR stream and the walker ignores). The next cycle the prefix sums ``cum[j]``
of the segment lengths (64-byte units; segments from the first zero length on count as empty)
are registered; each sum is an independent adder tree. For a unit offset ``u`` the segment is
the number of segment ends at or below ``u`` (eight comparators form a thermometer code), and
the lookup gives the segment address, ``u - cum[j]`` and the units left in the segment. The
``k``-th selected sector of the command's mask (``k`` = popcount of the mask below the
sector) starts at unit ``k * S/64`` (raw: ``k * ceil(A(t)/64)``, a 6 x 5-bit multiply); a
sector that spans segment boundaries is issued as one request per piece, each piece the
smaller of the units left in the segment and in the sector. A piece is at most one sector (at
most 1,216 bytes), so no request exceeds 4 KiB; the AXI master splits at 4 KiB boundaries.

Program fetch
-------------

*Entries.* An accepted ``idn_prog_fetch_t`` takes one of ``NPROG = 4`` program entries
(``prog_fetch_ready_o`` is high while one is free); the entry counts sectors issued and
done. The entry table (``idn_dma_prog_ent``) holds each entry's fetch, counts and flags, its
XOR control and whether its error event is ``IDN_DEV_XOR_POISON``; it picks the entries that
retire and owns the event register and the ``prog_ready`` pulse. ``idn_dma_prog`` connects it
to the issuer, the sector entries, the chain free and the XOR stream 0 and fill; the entry
state is passed to them as combinational outputs of its registers, so the split adds no
cycle. A fetch accepted in the cycle of an abort of its tag starts in error; the flags of a
retired entry are all rewritten when the entry is taken again. An issuer serves entries in
arrival order: scatter-list request and response, prefix sums, then per selected sector
(lowest index first, a priority encoder over the remaining mask): one of ``NSEC``
sector entries (32 in the datacenter configuration, 8 in boot; Entry counts), the sector's slot, the ordinal and offset, and the pieces. The issue takes
about six cycles per sector and three per further piece; reads stay outstanding up to the
master's limit of 32, so data return never waits on a round trip per sector.

*Chain walk.* The head slot comes with the fetch. When a sector takes its slot and more
sectors remain, the lookup of the next slot is sent at once and returns (two cycles after
its grant in the buffer manager) while the current sector's pieces are issued.

*Data.* The read context names the sector entry and the slot word of the request's first
beat; a returned beat goes to word ``context word + beat index`` of the entry's slot, so
read data of different requests may return in any order. The sector entry's last word and
its strobes are kept in a RAM word of the entry (``idn_ram_tp``, written when the issuer
takes the entry); a beat is registered while that word is read, then passes a three-entry
FIFO into the buffer write port (two cycles from beat to buffer write). A beat is taken only
while the FIFO has room for it and for the registered one, so the register never waits; the
entry read has a request outstanding and the entry written is free, so the RAM never reads
and writes one word in a cycle. For a raw sector the bytes of the last word beyond ``A(t)`` are
cleared. Each sector entry counts words requested and words written; when all requested
words are written and the issue of the sector is complete, the sector is done: a raw
sector counts as done at once, otherwise it waits for the encode job register
(``idn_enc_job_t`` with ``atag = idn_make_atag(die, block, page, sect)`` and ``t`` from the
fetch) and is freed when loaded into it.

*Completion.* ``idn_enc_done_t`` is matched by tag to its program entry (four comparators)
and counted. When every sector of the program is done, the entry retires with a
``prog_ready_tag_o`` pulse and an ``IDN_DEV_PROG_READY`` event.

*Errors and abort.* A read beat with ``err`` marks the program in error and queues one
``IDN_DEV_AXI_ERR`` event; an abort of the tag marks it in error without that event. A
fetch accepted while its tag is stopped (see Stop state and release) starts in error too:
an abort that came while the program waited for its slots, before the scheduler sent the
fetch, makes the DMA fetch nothing for it, free its chain and retire it with ``DRAINED`` and
``prog_ready_err``, so the scheduler cuts it and it completes ``ABORTED``. A program in
error issues no further piece or sector (the issuer checks before the address and
before the request of each piece); its sectors still outstanding land and are discarded (no
encode job) and encode jobs already queued are counted back. Once nothing is outstanding,
every slot of the program's chain is freed (``idn_free_req_t`` with ``prog = 1``), one
program at a time: from the head, the successor of a slot is read through the next-slot
lookup port before the slot is freed, since a freed slot may be reserved again at once and
its link rewritten; the chain length is the popcount of the fetch's sector mask, so the
successor of the last slot is never read. The walk takes the lookup port only while the
issuer has no lookup outstanding and holds the issuer's next sector until its own response
is back (about four cycles per slot). Then the entry retires with ``IDN_DEV_DRAINED`` and a
``prog_ready_tag_o`` pulse with ``prog_ready_err_o`` set, after which the scheduler cuts the
program. A sector that has landed and waits for the encode job register when its program
goes into error still gets its encode job (it is counted back like the jobs already queued).

*Re-encode (copyback).* A fetch with ``reenc`` (copyback chapter, DMA) carries the
destination's die, block, page and ``t`` and a chain whose slots already hold the corrected
source sectors. It takes a program entry like any fetch and is served in arrival order, but
the issuer goes from the order FIFO straight to the sector loop: no scatter-list lookup, no
prefix sums, no offset and no AXI read. Each selected sector (lowest index first) takes a
sector entry with the slot from the chain walk (the next-slot lookup as for a fetch, about
four cycles per sector) and no words to request: the entry starts with its issue ended and
its words complete, so it waits at once for the encode job register, which loads
``idn_enc_job_t`` with the slot, the tag, the dense sector index, the fetch's ``t`` and
``atag = idn_make_atag(die, block, page, sect)`` of the fetch (the destination's) as for a
fetched sector. The codec's encode job reads the data words only and rewrites the address
tag, CRC, parity and pad words of ``A(t)`` (copyback chapter, Codec); the DMA writes no word
of a re-encoded slot. The entry retires after its last ``enc_done`` with ``prog_ready`` and
``IDN_DEV_PROG_READY``, as after a fetch. A fetch with ``reenc`` and ``discard`` is taken in
error, as a fetch accepted while its tag is stopped: the issuer takes no sector for it, the
chain is freed (``prog = 1``, from the head, ``popcount(sect_mask)`` slots), then
``IDN_DEV_DRAINED`` and ``prog_ready_err``. An abort of the tag during a re-encode marks the
entry in error as for a fetch: the issuer takes no further sector, and a re-encode sector
that waits for the encode job register is done without a job (unlike a fetched sector that
has landed, which still gets its job); the job already in the register and the jobs the
codec has accepted are counted back by their ``enc_done``, then the chain is freed and the
entry retires with ``DRAINED`` and ``prog_ready_err``. A re-encode is never raw and never
has an AXI error. The XOR taps are not used.

*XOR stream 0 and the parity fill* (XOR engine chapter, Integration; ``idn_dma_prog_xstr``,
``idn_dma_prog_xfill``). The issuer loads the command's XOR control with the scatter list and
keeps it per program entry. A sector of an accumulating program (``xop`` 1) starts only with
one sector of words (``S / WB``) free in the stream FIFO and reserves it (in the sector state,
before its first AXI read, so it waits holding no request or buffer port); words of pieces
not issued (the program went into error) return at once. The FIFO holds eight sectors
(``min(8, NSEC)``), since a program sector holds its reservation over the AXI read latency.
Each word the landing path writes into a slot of an accumulating program is pushed one cycle
later (context, dense sector, word index, ``last`` on the program's final word when the
program is not in error). A program in error whose final word was not pushed retires only
after it has poisoned its context (``xpoison``, in a cycle without a delivery poison) and
pushed a zero word with ``last``; new accumulating sectors wait meanwhile, so that word finds
room. The stream's assertions check the issuer and the
landing path against a count of their own: every landing word of an accumulating program
had its place reserved by its sector's credit (``a_land_reserved``), no more words return
than were reserved (``a_ret_reserved``), reservations never exceed the FIFO
(``a_resv_bound``), and no word of a program lands after its last or end word
(``a_land_counted``). A parity program (``xop`` 2) sends the context read request (``xrd``)
when the issuer reaches it and the previous fill has ended (a parity program already in
error, aborted or cut, sends none, or withdraws one not yet presented: it reads nothing, and
the front end unlocks its context at its completion), then walks its sectors as for a host
fetch but
issues no AXI read: a started sector waits in the issuer until the fill has written its
``S / WB`` words, then counts as one piece of that many words. The fill takes the engine's
read-out beats through a two-entry FIFO and presents a beat of a selected sector, once the
issuer has started that sector, to the landing path as a read beat of the sector's entry
(context ``{entry, word}``); AXI read data and fill beats alternate there when both wait. Beats
of unselected sectors, and all beats after the issuer ended the program, are dropped, so
the read-out always runs to its last beat. A poisoned beat puts the program in error (its
events ``IDN_DEV_XOR_POISON`` and ``DRAINED``, ``prog_ready_err``), its started sector is cut
and the chain freed; the recovery engine completes it ``XOR_POISONED``. The fill's assertions
count the read-out themselves: its beats come in context order, the last one on the final
context word, a poisoned beat alone (``a_ro_order``, ``a_ro_poison_only``), and the landing
beats of a filled sector in word order (``a_fill_word_order``). Neither the stream-0 path nor
the fill has a unit bench: both are tested at the top only.

Read delivery
-------------

*Entries.* An accepted ``idn_deliver_t`` takes one of ``NDLV`` delivery entries (16 in the
datacenter configuration, 8 in boot; Entry counts)
(``deliver_ready_o`` is high while one is free and no release is pending). The issuer serves
them in arrival order: scatter-list request, prefix sums, ordinal and offset, then one write
request per piece (``mem_req_t`` with the entry index as context), each with a write-data
job (slot, first word, beats, erased, raw strobe information) in a four-entry FIFO; a
request is presented, and counted as issued, only while its job has room.

*Write data.* A generator takes the jobs in order. For each beat it reads the slot word
through the buffer read port, credited against a six-entry data FIFO (buffer latency plus
one, so one beat per cycle is sustained), with the beat's strobes and last flag in a side
FIFO matched to the in-order buffer responses. An erased sector writes all-ones beats
without reading the buffer, after the reads before it have returned. An ECC sector writes
its ``S`` data bytes; a raw sector ``A(t)`` bytes, the strobes cutting the last word.

*Responses.* Each write response (matched by context) is counted in its entry. When all
responses of an entry are back, the entry retires: the slot is freed (``prog = 0``) and
``IDN_DEV_DELIVERED`` is reported. Free and event are held in two output registers; a
retire waits until both are free.

*Errors and abort.* The first write response with ``err`` for a tag (no busy entry of the
tag already in error) queues ``IDN_DEV_AXI_ERR`` and marks every busy entry of the tag in
error; a delivery accepted while a busy entry of its tag is in error inherits the error, and
an abort marks the tag's entries likewise; a delivery accepted in the cycle of an abort of
its tag or of the first write error of its tag starts in error too. An entry in error
presents no further piece (a piece prepared but not yet presented, for instance waiting for
room in the job FIFO, is dropped; one already presented is held until accepted, as the
valid/ready rule requires); it retires when its outstanding responses are back, frees its
slot without ``IDN_DEV_DELIVERED``, and the last busy entry of the tag reports
``IDN_DEV_DRAINED``. A delivery accepted in the cycle the last entry in error retires
inherits the error and counts as a busy entry of the tag, so the retiring entry does not
report ``DRAINED`` and the new one does: one ``DRAINED`` per error episode. A delivery
accepted while its tag is stopped starts in error as well (it writes nothing, frees its
slot and, as the last entry of the tag in error, reports ``DRAINED``).

*XOR stream 1* (XOR engine chapter, Integration; the FIFO and its credits in
``idn_dma_dlv_xstr``). The issuer loads the command's XOR control with the scatter list. A sector of an accumulating read (``xop`` 1 or 2) reserves one
sector of words (``S / WB``: 16 datacenter, 64 boot) in a stream FIFO of two sectors before
it starts (in the prefix-sum state, so it waits holding no request, job or buffer port);
each data beat of its jobs is copied into the FIFO in the cycle it goes to the write
channel (context, dense sector index, word index, ``last`` on the final word when the
delivery carries ``xlast``, all ones for an erased sector). An accumulate-only sector
(``xop`` 2) issues no write request: one job of the whole sector whose beats go to the FIFO
only; the entry retires (slot freed, ``DELIVERED``) once the job's last beat is in the
FIFO. Words of pieces not issued (an entry that goes into error) return their credits at
once. The FIFO feeds the engine (``xsw1``) at the engine's pace; a sector once started never
waits on the engine. An accumulating entry that retires in error sends a poison of its
context (``xpoison``), with ``cancel`` when the delivery carried ``xlast`` and its last word
did not reach the FIFO.

Ordering of a read's end behind its words: each FIFO word carries its delivery entry, and
a count per entry of its words in the FIFO gives a registered flag per entry; an entry
retires (slot free, ``DELIVERED`` or ``DRAINED``, its poison) only once the flag is low,
that is once the engine has taken its last word. The end of a read that fails before its
final sector is a ``cancel`` on a poison port, either the DMA's at the retire or the
recovery engine's at the completion, which comes after the DMA's answers; either comes
after the read's words have left this FIFO. The engine holds such a cancel while a
stream-1 word of its context is still in its input FIFO or pipeline (XOR engine chapter,
Poison and outcome), so a cancel never lowers the word count ahead of the words it ends,
and a clear of the next stripe cannot be taken while one of them is in flight. The retire
waits only for words already in the FIFO (at most two sectors ahead of the engine), not
for later pushes, so it is bounded by the engine's pace. ``a_held_pop`` and
``a_held_sum`` check the per-entry counts against the FIFO; ``a_ret_after_words`` that no
word of an entry is pushed in the cycle it retires. Tested by ``dma_xor`` (both configurations: stream words against the
slot images in acceptance order, accumulate-only deliveries with no host write, no poison
without an error, 40 % back-pressure on the stream) and ``dma_xor_err`` (the same with write
errors and aborts: streams of deliveries in error end early, each accumulating delivery that
retires without ``DELIVERED`` poisons its context, with ``cancel`` when it carried ``xlast``
and its last word was not streamed; 120 reads since retires wait for the stream FIFO, with
60 the datacenter seed no longer met a cancel; the measured figures are under Results of
the stream-1 ordering in the XOR engine chapter).

Stop state and release
----------------------

``idn_dma_stop`` keeps one bit per tag (``NUM_TAGS`` flops), set by an abort of the tag and by
the first write error of one of its deliveries, and cleared by the tag's release or when the
front end accepts a new command of the tag (``cmd_valid_i``, ``cmd_tag_i``: a snoop of the
front end's command output); a set and a clear of one tag in the same cycle leave it set. The
paths read the bit of the fetch and of the delivery being presented (plus the same-cycle
abort and error terms): a fetch or delivery of a stopped tag starts in error. A stop so
applies only to the command of the tag accepted up to the stop's cycle, the rule the
recovery engine follows for aborts (recovery engine chapter, Abort order): an abort that
finds the tag without a command (idle, or its completion already pushed) leaves the bit set
with nothing of the tag in the DMA and no answer due, and the acceptance of the tag's next
command clears it before that command's first fetch or delivery, which follow the
acceptance (the scheduler registers the command first). This holds by construction. The
assertions check the order it relies on: no fetch or delivery of a tag in the cycle its
command is accepted, no write error of a tag in that cycle, and no acceptance of a tag whose
fetch or delivery was taken as stopped and not yet released (simulation-only flops, one per
tag, set at such a take and cleared by the release: a stopped command completes only after
its release). The stop covers what the entry flags cannot: a program fetched after its abort,
and a delivery that was still queued in the recovery engine when its tag's error episode had
already drained.

A release is an ``idn_deliver_t`` with ``stop_end`` set (no sector). The recovery engine
sends it for a stopped command (aborted or with an AXI error) once it sends nothing more of
it, behind the command's last delivery. The delivery path takes it without an entry into a
four-entry release queue (``deliver_ready_o`` for a release is the queue's room, whatever
the delivery entries hold, so a release waiting for its tag never holds the deliveries of
other tags): taking it clears the tag's stop bit, and the queue's head is answered with
``IDN_DEV_RELEASED`` once no delivery entry of its tag is busy and the program path holds
neither a program entry nor a pending event of the tag; releases are answered in arrival
order. No delivery of a released tag follows its release before ``RELEASED`` (the recovery
engine completes the command only after it), so the head's busy entries are those accepted
before it. The events of the tag's entries are in the event register before
those entries stop being busy, so ``RELEASED`` is the tag's last event: every delivery of it
has its write response back (or was stopped) and its slot freed or in the free register.
The recovery engine completes a stopped command only after ``RELEASED``.

Shared ports
------------

The scatter-list port uses ``idn_rr_arb`` with the grant held until the front end accepts
the request; each path has at most one lookup outstanding, so a two-entry FIFO of requester
indices routes the in-order responses. Events from both paths, and their slot frees, are
merged by two more ``idn_rr_arb`` with the grant held until accepted.

Throughput
----------

The requirement is that the DMA does not limit eight channels of reads, with program fetch
overlapped: at least 26 bytes per cycle delivered for reads and 24 bytes per cycle taken
from AXI for sequential two-plane programs, with 100-cycle AXI latency (datacenter). Eight
channels at 4 bytes per cycle carry at most ``32 * S / A(t)`` bytes of sector data per
cycle, 29.7 at ``t = 40`` (``A = 1102``). The argument, per path (datacenter, 64-byte beats,
1 KiB sectors of 16 beats):

* *Delivery data rate.* The generator issues one buffer read per cycle against six credits
  (3-cycle buffer latency plus the registered counts), so it sustains one 64-byte beat per
  cycle: 64 bytes per cycle while the buffer grants the read port.
* *Delivery issue rate.* A sector whose host range lies in one segment takes the
  scatter-list request and response, two cycles of prefix sums and five cycles to its write
  request: about 10 cycles plus the front end's lookup latency, 3 more per further piece.
  The issuer works on the next sector while the data of earlier ones streams, so its rate
  (about 100 bytes per cycle) is above the data rate.
* *Delivery in flight.* ``NDLV`` entries each hold one sector from acceptance to its last
  write response: about 10 cycles of issue, 16 beats and the write round trip (the AXI
  latency ``L`` plus about 10 cycles in the master and bridge), about ``L + 40`` cycles.
  With ``NDLV = 16``: ``16 * 1024 / 140`` = 117 bytes per cycle at ``L = 100`` and
  ``16 * 1024 / 440`` = 37 at ``L = 400``, above the 29.7 that eight channels can deliver.
* *Program fetch.* ``NSEC`` sector entries each hold one sector from its read request until
  it is loaded into the encode job register (the encode itself does not hold it): issue,
  the latency ``L`` plus the master's and bridge's, 16 beats, about ``L + 35`` cycles. With
  ``NSEC = 32``: ``32 * 1024 / 435`` = 75 bytes per cycle at ``L = 400`` against the 24
  required. The issuer moves from one program to the next without waiting for the
  first one's data (entries in arrival order, up to ``NPROG = 4`` programs queued), so the
  fetch of one program overlaps the encode of the previous one and the reads.
* The two paths share only the scatter-list port (one lookup per sector per path) and the
  event and free ports (one transfer per sector), each able to take one request per cycle.

*Entry counts.* The sectors a path must hold in flight are its rate times the time one
sector stays in its entry (Little's law). A flash back end behind PCIe sees about 1 us of
host memory latency, 400 core cycles. Program fetch: 24 bytes per cycle times about 435
cycles is 10,440 bytes, eleven 1 KiB sectors; delivery: 29.7 bytes per cycle (eight
channels at ``t = 40``) times about 440 cycles is 13,070 bytes, thirteen sectors. Eight
entries per direction covered this at 100 cycles of latency (about 140 cycles per sector)
but not at 400: with whole-page host buffers, whose sectors are one or two bursts each, the
eight entries, not the master's ID pools, bounded the transfers in flight. The counts are
therefore derived from the configuration in ``idn_dma``: one program-sector entry per AXI
read ID and one delivery entry per write ID, ``NSEC = min(AXI_MAX_RD, BUF_SECTORS / 2)``
and ``NDLV = min(AXI_MAX_WR, BUF_SECTORS / 2)``, so that even when every sector is a single
burst the paths can keep every ID of the master busy, and the ID pools stay the bound the
interface chapter names. The cap at half the buffer's slots scales the boot configuration
down: an entry holds one slot while its sector is in flight, and its 16 slots cannot have
more than eight sectors of one direction in flight; it keeps ``NSEC = NDLV = 8``. The
datacenter configuration has ``NSEC = 32`` and ``NDLV = 16`` (``NPROG = 4`` program entries
in both: four programs hold up to 128 sectors, more than the 32 sector entries). At 400
cycles this gives 75 and 37 bytes per cycle (above), about three and 1.25 times the
figures required.

*Timing at 400 MHz.* Per-entry state that is compared in parallel (word counts, busy and
end flags, tags of the delivery entries) stays in flops; the wide per-entry words that are
only read by index sit in the RAM wrapper: the last word and the 64 strobes of a program
sector entry, read by the returned beat's entry index, are read in the cycle the beat is
registered, so the data path of a beat is a compare with one registered word and the
strobe mask, not a 32-way multiplexer of 71 bits. The completion pick forms the no-job term
of each entry beside the priority encoder, not behind it. What remains indexed in one cycle
is narrow: the 10-bit slot and 5-bit sector of the entry picked for the encode job register
(a 32-way multiplexer behind a 32-bit priority encoder), the slot of the beat's entry, the
2-bit program index of a landing beat, and in the delivery path the tag of the entry a write
response names (a 16-way multiplexer of 8 bits before sixteen tag comparators). No synthesis
of the new counts was run here.
With the re-encode fetch, ``make synth RUNS=dc_dma`` (slow corner, 2.5 ns) gave 86,764 cells
and a worst setup slack of +655.7 ps, on the delivery issuer's path from its current entry to
the scatter-list tag; the worst path ending in a register of the program path has +825.9 ps
and the worst into the encode job register (through the re-encode drop term of the pick)
+1,255.4 ps (OpenSTA on the same netlist).

Measured in a scratch bench of the DMA alone (outside the repository and not part of the
test suite; models of the AXI master, buffer, front end and codec; no back-pressure; a
2-cycle scatter-list lookup; each AXI read request and each write response delayed by a
uniform 67 to 134 cycles, a mean of about 100; 64 commands of random masks and scatter
lists): 55.0 bytes per cycle delivered (1,359 sectors in 25,291 cycles) and 53.4 bytes per
cycle of program data fetched (1,392 sectors in 26,671 cycles), datacenter configuration.
With delays of 100 to 200 cycles (mean 150): 42.2 and 41.9 bytes per cycle. These are
figures of the DMA alone; the top-level environment measures the acceptance figures.

In the top, the sequential program figure at 400 cycles of AXI latency was not bound by
the DMA: in ``top_acc_prog_lat400_dc`` (traced with ``+trace_top``) the DMA held about one
program at a time (1.05 on average, at most two, none waiting for a program entry), each
from its fetch to ``prog_ready`` in 1,634 cycles (median; 1,246 at the short latency of
``top_acc_prog_dc``), while the channels' buses idled behind the order in which the scheduler reserved
programs. With the scheduler's program choice (scheduler chapter, Reservations) the test
takes 28.35 bytes per cycle over the whole run and 28.15 in the steady window (23.30 and
22.56 before; target 24), with 1.3 programs in the DMA on average and 19.4 reads
outstanding (15.3 before); the DMA is unchanged.

Assertions
----------

Valid/ready stability of the fetch, delivery, read and write requests, write data, encode
jobs, buffer reads and writes, lookups, frees, events and scatter-list requests (at each
issuer and at the shared port); releases taken only with room in the release queue; tags
of the stop state in range; no acceptance of a tag whose fetch or delivery was taken as
stopped and not released, and no fetch, delivery or write error of a tag in its acceptance
cycle (Stop state and release); in ``idn_dma_sgl``: prefix sums non-decreasing, segment ends a
thermometer code, a
lookup inside its segment, ready two cycles after a load, total length within eight
segments; every sector inside the scatter
list; read beats and write responses only for busy entries with transfers outstanding;
request lengths of 1 beat to 4 KiB; every encode done matching exactly one program entry
(the entry checks are in ``idn_dma_prog_ent``);
buffer read data only for a read issued; scatter-list responses only with a request.
Re-encode: a re-encode entry never makes a scatter-list request, a read piece or a read
request and the issuer leaves its sector state only to idle while serving it; no read beat
or piece names a re-encode sector entry; every accepted encode job matches exactly one
program entry; the encode jobs accepted for a re-encode entry never exceed its selected
sectors and equal them when it retires with ``PROG_READY``; ``discard`` only with ``reenc``
and ``reenc`` never with ``raw``.

Verification status
-------------------

Lint (Verilator ``-Wall``, slang) and the Yosys elaboration check pass in both
configurations (``lint/harness/idn_lint_dma.sv``).

The unit bench ``dv/dma/tb_idn_dma`` (tests ``dma_prog``, ``dma_dlv``, ``dma_sgl``,
``dma_err``, ``dma_abort``, ``dma_random`` with two seeds and ``dma_reset`` in both
configurations, ``dma_tput`` and ``dma_tput_prog`` in the datacenter configuration) passes
all 18 tests; with the stop state and releases it passes these and ``dma_stop`` in both
configurations (20 tests, ``bash dv/scripts/run_tests.sh`` on their lines of
``dv/tests.txt``), with the same throughput figures. It measured 60.00 bytes per cycle
delivered (262,144 bytes in 4,369 cycles; the eight-channel figure is 29.74, the requirement
26) and 55.45 bytes per cycle of program data fetched (393,216 bytes in 7,091 cycles; the
requirement 24). With the release queue it passes these and
``dma_relq`` in both configurations (22 tests, ``bash dv/scripts/run_tests.sh`` on the
``dma_*`` lines of ``dv/tests.txt``), with the same two figures. Its first run found that
a delivery piece prepared before its tag's write error or abort was still presented after
it; the delivery issuer now drops such a piece
(Read delivery, errors and abort).

A scratch bench outside the repository (models of the AXI master, buffer, front end and
codec; random back-pressure, out-of-order read data and write responses, random initial
state) also passed in both configurations, three seeds each; its throughput figures are
those of the throughput section. Reading the RTL against this chapter before either bench
ran found and fixed: error flags of a reused entry kept from its previous use (both paths),
a write request counted as issued while its data job had no room, plane-1 sector indices of
the boot configuration taken as mask bits, and an abort or first error in the cycle an entry
is taken being missed.

The bench models the recovery engine's releases: a tag that was aborted or had a write error is
released before it is used again and goes back to the pool on ``RELEASED``; the scoreboard
tracks the stop state of each tag (a delivery or fetch accepted more than three cycles after
the tag's stop must be in error; within three cycles either way) and checks that ``RELEASED``
follows a release and comes only when every delivery of the tag accepted before it has its
responses and outcome, with no program of the tag open. A delivery ``DRAINED`` names the
sector of the entry that reports it (the last busy entry of the tag in error); the
scoreboard counts it for that entry and for the entries of the tag in error whose slot frees
came before it (free and event leave together and a retire waits for both registers), not
for an entry still holding its slot: that one was accepted after the reporting entry retired
(for instance a delivery of the stopped tag taken into the entry the retire left free while
``DRAINED`` still waited in its register) and reports a ``DRAINED`` of its own. A second
``DRAINED`` from an entry accepted by the cycle of an earlier reporting entry's retire
(known from the first cycle its free was presented, when the free port presented nothing or
a taken delivery free in the cycle before) fails the test: one ``DRAINED`` per error
episode. ``dma_stop`` (directed): a program
whose tag is aborted before its fetch is presented fetches nothing (any read request fails the
test), frees its chain and ends with ``prog_ready_err`` and ``DRAINED``; after the release a
new program of the same tag completes normally; a delivery accepted after its tag's write error
has drained is not written; an abort of an idle tag followed by the acceptance of a new command
of the tag leaves a program of that tag presented right after it to complete normally.
``dma_relq`` (directed): a read of three sectors is aborted while its writes are throttled and
its release is sent at once, before its entries have drained; a second command's delivery
queued behind the release must be taken while the release still waits for its ``RELEASED``
(before the release queue, the DMA took nothing while a release was pending). ``dma_accept``
(directed): an abort of an idle tag, the acceptance of a new command of the tag in the next
cycle and its program fetch taken in the cycle after the acceptance must complete normally; an
abort in the very cycle of the acceptance applies to the new command, whose fetch (taken in the
next cycle) starts in error, fetches nothing, frees its chain and reports ``prog_ready_err``
and ``DRAINED``. With it the bench has 24 tests (``dma_*`` lines of ``dv/tests.txt``), all
passing.

With the entry counts from the configuration (``NSEC = 32``, ``NDLV = 16`` in the datacenter
configuration; Throughput, Entry counts) the throughput tests take ``+lat=N`` (fixed host
latency of read data and write responses, 100 cycles unless given) and ``+chk_out=1``
(the outstanding requests of the bench's AXI port models must reach ``AXI_MAX_RD`` or
``AXI_MAX_WR``); ``dma_tput_lat400_dc`` and ``dma_tput_prog_lat400_dc`` run them at 400
cycles. The 26 ``dma_*`` lines of ``dv/tests.txt`` pass (``bash dv/scripts/run_tests.sh``).
Measured: ``dma_tput_dc`` 62.21 bytes per cycle delivered (262,144 bytes in 4,214 cycles, at
most 11 writes outstanding), ``dma_tput_prog_dc`` 64.00 bytes per cycle fetched (393,216 in
6,144 cycles, 32 reads outstanding), ``dma_tput_lat400_dc`` 35.54 bytes per cycle delivered
(231,424 bytes in 6,512 cycles; 16 writes outstanding; target 29.74) and
``dma_tput_prog_lat400_dc`` 60.04 bytes per cycle fetched (393,216 in 6,549 cycles; 32
reads outstanding; target 24). The previous DMA (eight entries per direction), built in a
scratch copy with the same bench, fails both 400-cycle tests: 18.40 and 19.48 bytes per
cycle, at most eight writes and eight reads outstanding.
With the re-encode fetch (Program fetch, Re-encode) the bench's re-encode test is
``dma_cb`` (below); its existing ``dma_*`` lines were
run on the change: 29 of the 30 pass, and ``dma_xor_err_boot`` fails with "DRAINED for
delivery tag 8 with no entry of the tag in error" (delivery path, which the change does not
touch) exactly as it does without the change on the commit that added the copyback fields to
``idn_pkg`` (wider ``idn_cmd_t`` and ``idn_prog_fetch_t``, no other RTL change); it passes on
the commit before, so the wider structures moved its random trajectory. A probe in a scratch
copy shows the case: the last entry in error of tag 8 retires with ``DRAINED``, and in the
next cycle, before the event sink takes that event, a new delivery of the tag is accepted;
the tag is stopped, so it starts in error and later reports its own ``DRAINED``, as Read
delivery, Errors and abort specifies. The scoreboard counts that delivery into the first
episode (it compares acceptance cycles with the cycle the sink took the event, not the cycle
of the retire) and then finds no entry for the second ``DRAINED``: a scoreboard boundary
case, since fixed in the scoreboard (a ``DRAINED`` counts for the entry it names and the
entries in error freed before it; all ``dma_*`` lines pass). A scratch copy of the bench
outside the repository, whose program source marked a share of the non-raw fetches ``reenc``
(some with ``discard``), with the scoreboard's word-count check skipped for them and a
failure on any scatter-list lookup or AXI read of a re-encode, ran ``dma_random`` (two
seeds), ``dma_abort`` (two seeds), ``dma_prog`` and ``dma_reset`` in both configurations with
every assertion on: 162 re-encode fetches (20 with ``discard``) and 1,125 re-encode encode
jobs in the passing runs, each job checked against its fetch's ``t``, address tag and dense
sector index, and every discard or aborted re-encode ending with ``prog_ready_err``,
``DRAINED`` and its whole chain freed. One ``dma_abort`` seed failed in that copy on a
scoreboard rule, not on the RTL: the scoreboard requires the error outcome for an abort up to
three cycles after the last ``enc_done``, while the entry retires in the cycle after its last
``enc_done`` (there, ``PROG_READY`` one cycle after an abort that came one cycle after the
last ``enc_done``); a fetch has the same timing.

``dma_drain_edge`` (directed, both configurations) exercises the same-cycle clause of Read
delivery, Errors and abort. In each trial a delivery of another tag fills the free and event
output registers while both ports are held, the first delivery of a tag goes into error (a
write error on its sector, or an abort of the tag) and waits for the registers with its
responses back; then the ports are released and a second delivery is presented at a swept
distance from the release (-4 to +6 cycles, the event port released 0, +2 or -2 cycles from
the free port): 33 trials for each of three variants, the second delivery of the stopped tag
after a write error or after an abort, or of another, clean tag after a write error. The
first delivery's retire cycle is the scoreboard's (from its free's first presentation); the
second's acceptance fell at offsets -7 to +5 from it with the write errors and -6 to +6 with
the abort, -1, 0 and +1 three times each in every variant and both configurations. The test
counts the tag's ``DRAINED`` events on the event port: for the stopped tag one for an offset up
to 0 (at 0 reported by the second delivery only), two from +1; with the other tag's delivery
one at every offset (reported by the first delivery; the other is delivered). It fails unless
-1, 0 and +1 each occurred in every variant. Both tests pass. In scratch copies, with the
inherit term of the retire removed (mutant row p5) both fail at the first same-cycle trial,
by the scoreboard's one-``DRAINED``-per-episode check and by the test's count; with the
inherit term's tag comparison removed (a delivery of any tag inherits) both fail at the first
same-cycle trial of the other-tag variant, by the trial's watchdog (no ``DRAINED`` for the
tag).

In the top, the whole-page phase of ``top_host_dc`` (two-plane programs and reads on every
die with the firmware's scatter lists, 800 core cycles of AXI latency) reached 32 reads and
16 writes outstanding; ``top_host_boot`` reached 15 and 14 in
the same phase (eight entries per direction, not checked against the ID pools).

``dma_cb`` (copyback, both configurations; test plan, Copyback: front-end, recovery-engine and
DMA benches): re-encode fetches, discard fetches, aborts during the re-encode and before the
fetch, and a random mix with host programs and deliveries. The scoreboard treats a
``reenc`` fetch as landed at its acceptance and fails any AXI read, scatter-list lookup or
buffer write for it, an encode job of a discard fetch, and an encode job of an aborted
re-encode presented more than three cycles after the abort. It passes in both
configurations (``dma_cb_dc``: 43 copyback fetches, 9 discards, 6 aborted, 370 re-encode
jobs; ``dma_cb_boot``: 39, 12, 8, 96), and the other ``dma_*`` tests pass with the
scoreboard change except ``dma_xor_err_boot``, which fails in the same way on the RTL and
bench before the copyback changes (a ``DRAINED`` for delivery tag 8 with no entry of the tag
in error, cycle 7,898; not analysed).

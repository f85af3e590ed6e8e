DMA
===

The DMA (``idn_dma``) moves sector data between host memory and the buffer: program data
from host memory into the reserved slot chains (``idn_dma_prog``), and delivered read
sectors from their slots to host memory (``idn_dma_dlv``). The top shares the
scatter-list lookup port of the front end between the two paths and merges their events
to the recovery engine. Ports are those of the interface chapter (unit ports: idn_dma).

Scatter-list position (``idn_dma_sgl``)
---------------------------------------

A path loads the ``idn_sgl_t`` of its tag (the command's own sector mask and eight
segments). The next cycle the prefix sums ``cum[j]`` of the segment lengths (64-byte
units; segments from the first zero length on count as empty) are registered; each sum is
an independent adder tree. For a unit offset ``u`` the segment is the number of segment
ends at or below ``u`` (eight comparators form a thermometer code), and the lookup gives
the segment address, ``u - cum[j]`` and the units left in the segment. The ``k``-th
selected sector of the command's mask (``k`` = popcount of the mask below the sector)
starts at unit ``k * S/64`` (raw: ``k * ceil(A(t)/64)``, a 6 x 5-bit multiply); a sector
that spans segment boundaries is issued as one request per piece, each piece the smaller
of the units left in the segment and in the sector. A piece is at most one sector (at most
1,216 bytes), so no request exceeds 4 KiB; the AXI master splits at 4 KiB boundaries.

Program fetch
-------------

*Entries.* An accepted ``idn_prog_fetch_t`` takes one of ``NPROG = 4`` program entries
(``prog_fetch_ready_o`` is high while one is free); the entry counts sectors issued and
done. An issuer serves entries in arrival order: scatter-list request and response, prefix
sums, then per selected sector (lowest index first, a priority encoder over the remaining
mask): one of ``NSEC = 8`` sector entries, the sector's slot, the ordinal and offset, and
the pieces. The issue takes about six cycles per sector and three per further piece; reads
stay outstanding up to the master's limit of 32, so data return never waits on a round
trip per sector.

*Chain walk.* The head slot comes with the fetch. When a sector takes its slot and more
sectors remain, the lookup of the next slot is sent at once and returns (two cycles after
its grant in the buffer manager) while the current sector's pieces are issued.

*Data.* The read context names the sector entry and the slot word of the request's first
beat; a returned beat goes to word ``context word + beat index`` of the entry's slot, so
read data of different requests may return in any order. Beats pass a two-entry FIFO into
the buffer write port. For a raw sector the bytes of the last word beyond ``A(t)`` are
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
program in error issues no further piece or sector; its sectors still outstanding land and
are discarded (no encode job), encode jobs already queued are counted back, and the entry
then retires with ``IDN_DEV_DRAINED``. Program slots are not freed by the DMA.

Read delivery
-------------

*Entries.* An accepted ``idn_deliver_t`` takes one of ``NDLV = 8`` delivery entries
(``deliver_ready_o`` is high while one is free). The issuer serves them in arrival order:
scatter-list request, prefix sums, ordinal and offset, then one write request per piece
(``mem_req_t`` with the entry index as context), each with a write-data job (slot, first
word, beats, erased, raw strobe information) in a four-entry FIFO; a request is presented
only when its job has room.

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
error; a delivery accepted while a busy entry of its tag is in error inherits the error,
and an abort marks the tag's entries likewise. An entry in error issues no further piece;
it retires when its outstanding responses are back, frees its slot without
``IDN_DEV_DELIVERED``, and the last busy entry of the tag reports ``IDN_DEV_DRAINED``.

Shared ports
------------

The scatter-list port uses ``idn_rr_arb`` with the grant held until the front end accepts
the request; each path has at most one lookup outstanding, so a two-entry FIFO of requester
indices routes the in-order responses. Events from both paths are merged by a second
``idn_rr_arb`` with the grant held until accepted.

Throughput
----------

The requirement is at least 24 bytes per cycle from AXI for sequential two-plane programs
and 26 bytes per cycle delivered for reads, with 100-cycle AXI latency. In the datacenter
configuration a sector is 16 beats; with up to ``NSEC`` sectors (8 KiB) of reads and
``NDLV`` sectors of writes in flight, the in-flight data exceeds the 2.6 KB that 26 bytes per
cycle needs over a 100-cycle round trip, and the issue rate (about ten cycles per sector
including the scatter-list lookup) is above one sector per 40 cycles. These figures are
derived, not measured: the DMA has no unit bench; the top-level environment measures them.

Assertions
----------

Valid/ready stability of the fetch, delivery, read and write requests, write data, encode
jobs, lookups, frees, events and scatter-list requests; every sector inside the scatter
list; read beats and write responses only for busy entries with transfers outstanding;
request lengths of 1 beat to 4 KiB; every encode done matching exactly one program entry;
buffer read data only for a read issued; scatter-list responses only with a request.

Verification status
-------------------

The DMA is checked by Verilator ``-Wall`` and slang lint and the Yosys elaboration check in
both configurations (``lint/harness/idn_lint_dma.sv``). It has not been simulated in a unit
bench; its function is covered by the top-level environment.

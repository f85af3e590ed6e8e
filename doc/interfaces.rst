Interfaces
==========

This chapter fixes every format and boundary that units are written against: the host
data structures, the on-flash sector format, the BCH code conventions, the NAND PHY
interface and the inter-unit structs. The structs are declared in ``rtl/common/idn_pkg.sv``
(fixed widths) and by the macro ``IDN_TYPEDEFS(CFG)`` in ``rtl/common/idn_typedefs.svh``
(widths that depend on the configuration). Sizes named ``S``, ``m``, ``t``, ``p`` are the
sector size, the field degree, the correction strength and the lane width.

Host data structures
--------------------

All host structures are little-endian: byte ``i`` of a structure occupies bits
``[8i+7:8i]`` of its packed struct, and byte ``i`` of an AXI beat occupies data bits
``[8i+7:8i]``.

Submission rings and doorbells
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four submission rings (SQ 0..3) of 64-byte descriptors. Each ring has a base address
(64-byte aligned), a size of ``2^SIZE`` entries (``SIZE`` 1..16; 0 disables the ring), a
tail doorbell written by firmware (index of the next entry firmware will fill) and a head
index owned by the block (index of the next entry the block will fetch). The ring is empty
when head equals tail. Entry ``i`` is at ``base + 64 * i``. The head register is readable;
firmware may reuse an entry once the head has passed it.

Ring fetch picks rings by weighted round-robin (weight 1..255 per ring, register
``SQ_WEIGHT``) and reads up to ``PREFETCH`` consecutive descriptors of one ring in one
burst, limited by free prefetch space; a burst never wraps the ring and never crosses a
4 KiB boundary. When the die queue of a ring's head descriptor is full, that ring waits and
the other rings go on.

Completion rings
~~~~~~~~~~~~~~~~

Four completion rings (CQ 0..3) of 16-byte entries; the completion of a command fetched
from SQ ``r`` goes to CQ ``r``. Each ring has a base (64-byte aligned), a size of ``2^SIZE``
entries, a tail index owned by the block and a head doorbell written by firmware (index of
the next entry firmware will read). The block writes an entry only when the ring is not
full (``tail + 1 == head`` modulo the size is full), so it never overwrites an unread entry;
a full ring holds that ring's completions and no other ring's. The phase bit of the entries
written on the first pass over the ring is 1 and flips on every wrap; firmware clears the
ring memory before enabling it.

Completions are written out of order, in the order commands finish. A command's completion
is written only after the write responses of all its data; the completion interrupt counts
a completion only after the completion's own write response.

Descriptor
~~~~~~~~~~

64 bytes: a 16-byte header and eight 6-byte scatter segments (``idn_desc_t``).

=======  ============  ==============================================================
Byte     Field         Meaning
=======  ============  ==============================================================
0 [3:0]  opcode        ``idn_opc_e``: 1 read, 2 program, 3 erase, 4 reset, 5 read ID,
                       6 read status, 7 set features, 8 get features, 9 raw read,
                       10 raw program, 11 XOR read-out, 12 copyback; others invalid
0 [7:4]  flags         bit 0: interrupt on completion (counts toward coalescing);
                       other bits zero
1        tag           0..tags-1, chosen by firmware
2        die           global die index ``channel * DIES_PER_CH + die in channel``
3        plane_mask    bits [1:0]: planes; non-zero for read, program, erase; other bits
                       zero
4..5     block         block within a plane
6..7     page          page within the block
8..11    sect_mask     bit ``16p + i``: sector ``i`` of plane ``p`` (reads, programs);
                       set features: the four parameter bytes P1..P4 (byte 8 = P1)
12       t             correction strength, ``T_MIN..T_MAX`` (reads and programs with ECC)
13       retry_ctl     bit 7: read retry enabled; bits [3:0]: attempts after the first
                       read (0..15)
14       retry_first   bits [3:0]: first retry table entry
15       feat_addr     feature address (set/get features); address byte (read ID);
                       XOR control (read, program, XOR read-out; ``idn_xor_ctl_t``,
                       below); zero for the other opcodes
16..63   seg[0..7]     segment ``j`` at bytes ``16 + 6j .. 21 + 6j``; copyback: the
                       destination (``idn_cb_dst_t``, below) in bytes 16..23, bytes
                       24..63 zero
=======  ============  ==============================================================

A segment is 48 bits: bits [6:0] length in 64-byte units (1..64, 0 ends the list), bits
[47:7] host address bits [46:6] (segments are 64-byte aligned; bit 47 of the host address
is zero). The segments, taken in order up to the first zero length, form the command's
host buffer; the ``k``-th selected sector of a read or program (in increasing sector index
order, plane 0 first) occupies bytes ``k*S .. k*S+S-1`` of that buffer. A raw sector
occupies a stride of ``A(t)`` rounded up to 64 bytes, where ``A(t)`` is the sector area
below.

XOR control byte (byte 15 of a read, a program with ECC and an XOR read-out; the XOR
engine chapter gives the behaviour):

=======  ======  ==================================================================
Bits     Field   Meaning
=======  ======  ==================================================================
[1:0]    ctx     XOR context, below the configuration's contexts (4 datacenter,
                 1 boot)
[3:2]    xop     ``idn_xop_e``: 0 none; 1 accumulate (read: the corrected sectors
                 also accumulate into the context; program: the fetched sectors
                 also accumulate); 2 read: accumulate-only read (no host delivery,
                 the scatter list is ignored), program: parity program (the data
                 comes from the context, the scatter list is ignored); 3 reserved
[6:4]    rsvd    zero
[7]      clear   with ``xop`` 1 or 2 on a read, or 1 on a program: clear the
                 context before this command accumulates (the first member of a
                 stripe)
=======  ======  ==================================================================

An XOR read-out (opcode 11) moves no NAND data: the selected sectors of the context
(``plane_mask`` and ``sect_mask`` as for a read; context sector ``p * SPP + i`` for sector
``i`` of plane ``p``) go to host memory through the scatter list, sector data only, laid
out as a read's. Its ``ctx`` names the context; ``xop`` and ``clear`` are zero; die, block,
page, t and the retry bytes are ignored.

A copyback (opcode 12) reads the source page (die, plane mask, block, page, sector mask, t,
retry policy as for a read), corrects it and programs the selected sectors, re-encoded with
the destination's t, address tag and scrambler seed, into the destination page; no host
data moves. Its destination (``idn_cb_dst_t``, bytes 16..23):

=======  ======  ==================================================================
Byte     Field   Meaning
=======  ======  ==================================================================
16       die     global destination die index (any die, on the source's channel or
                 another)
17       rsvd    zero
18..19   block   destination block within a plane; the plane mask is the source's
20..21   page    destination page within the block
22       t       destination correction strength, ``T_MIN..T_MAX``
23       rsvd    zero
=======  ======  ==================================================================

XOR read-out and copyback are operations of the next release; the XOR engine and copyback
chapters say which parts this version of the RTL builds. This version's front end checks byte
15 by the rules below; reads and programs with XOR control, XOR read-outs and copybacks
(opcode 12) run in both configurations.

Sector ``i`` of plane ``p`` of the source goes to sector ``i`` of plane ``p`` of the
destination. Its completion's ``result`` carries the failed sector mask of the source read
(uncorrectable or erased sectors) or the plane mask of a destination program failure.

A descriptor is invalid, completes at once with status ``INVALID`` and never reaches a die
when: the opcode is undefined; the die is out of range; a reserved bit is set; for read,
program, erase, raw read, raw program and copyback the plane mask is zero or names a plane
beyond ``PLANES``; for read, program and copyback ``t`` (a copyback's source ``t``) is
outside ``T_MIN..T_MAX``, the sector mask is zero or names a sector outside the planes of
the plane mask or beyond the sectors per page; the page does not fit the page bits of
``ADDR_FMT``; the scatter list covers fewer bytes than the selected sectors need (not
checked for an accumulate-only read, a parity program or a copyback, which have none); the
XOR control byte is not zero on an opcode other than read, program with ECC and XOR
read-out, names a context the configuration does not have, has ``xop`` 3, a reserved bit,
``clear`` without an accumulate or on a parity program, or on an XOR read-out ``xop`` or
``clear`` set; for a copyback the destination die is out of range, the destination ``t``
outside ``T_MIN..T_MAX``, the destination page does not fit ``ADDR_FMT``, the destination
die, block and page are the source's (a copyback onto its own source page), or a reserved
destination byte (17, 23) or any of bytes 24..63 is not zero. A descriptor whose tag is
still busy is consumed, not executed and not completed (a completion by that tag would be
confused with the running command's): the error log records ring, index and tag, and the
error interrupt status ``TAG_BUSY`` is set.

Completion entry
~~~~~~~~~~~~~~~~

16 bytes (``idn_cpl_t``).

=========  ============  ============================================================
Byte       Field         Meaning
=========  ============  ============================================================
0          tag
1          status        ``idn_status_e``: 0 OK, 1 INVALID, 2 UNCORR, 3 PROG_FAIL,
                         4 ERASE_FAIL, 5 TIMEOUT, 6 RESET_ABORT, 7 AXI_ERR, 8 ABORTED,
                         9 XOR_POISONED (a parity program or XOR read-out of a
                         poisoned context: no data moved)
2          sq            submission ring of the command
3          retries       read-retry attempts used
4..7       result        read: failed (uncorrectable) sector mask; program or erase
                         fail: plane mask; read ID: four ID bytes; read status: the status
                         byte; get features: P1..P4; reset, set features: the status
                         byte of its last status read
8..11      erased_mask   sectors delivered as erased (all ones)
12..13     tot_cbits     bits corrected in the command (saturating)
14         max_cbits     most bits corrected in one sector
15 [6:0]   reserved      zero
15 [7]     phase         see the completion rings
=========  ============  ============================================================

A read completes ``OK`` when every selected sector was delivered (clean, corrected or
erased), possibly after retries; ``UNCORR`` when sectors remain uncorrectable after the
retry policy, with those sectors in ``result`` and not written to host memory.

On-flash format
---------------

Sector area
~~~~~~~~~~~

Each sector occupies an area of ``A(t) = S + 8 + P(t)`` bytes, ``P(t) = ceil(m*t/8)``:

=====================  ===========  =============================================
Bytes                  Field        Content
=====================  ===========  =============================================
``0 .. S-1``           data         host data
``S .. S+3``           address tag  ``idn_atag_t``, little-endian: [31:27] die,
                                    [26:22] sector index, [21:16] page bits [5:0],
                                    [15:0] block
``S+4 .. S+7``         CRC-32       over bytes ``0 .. S+3``, little-endian
``S+8 .. S+7+P(t)``    parity       BCH parity, see below
=====================  ===========  =============================================

The CRC is CRC-32 with the IEEE 802.3 polynomial in reflected form (``EDB88320h``),
initial value and final XOR ``FFFFFFFFh`` (the value of zlib's ``crc32``). Raw reads and
programs move the area as it is, with no codec, CRC or scrambler.

Page layout
~~~~~~~~~~~

Sector ``i`` of plane ``p`` starts at column ``i * A(t)`` of that plane's page; a page
written with one ``t`` must be read with the same ``t``. The die's page, including its
spare area, must hold ``SPP * A(T_MAX)`` bytes (18,528 bytes datacenter, 2,132 bytes boot).
Columns take two address cycles, low byte first. The row address takes three cycles, low
byte first: ``row = (block << (PB + 1)) | (plane << PB) | page``, with ``PB`` the page bits
of register ``ADDR_FMT``.

Scrambler
~~~~~~~~~

The whole sector area except raw ones is scrambled after encoding and descrambled before
decoding: bit ``k`` of the area (byte ``k/8``, bit ``7 - k%8``, bit 7 first) is XORed with
output bit ``k`` of a Fibonacci LFSR ``x^32 + x^22 + x^2 + x + 1``:
``out = s[31]``, ``s <= {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]}``, one step per bit. The
state is loaded at the start of each sector area with ``idn_scr_seed(die, block, page,
sector index)`` (``idn_pkg``), so any sector can be read alone. Register ``CTRL.SCR_EN``
(reset 1) enables it.

Zero-bit count and erased sectors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PHY adapter counts the zero bits of each sector area as read from the die, before
descrambling. A sector whose count is at or below register ``ERASED_THRESH`` is erased: it
is not decoded, it is delivered as all ones and flagged in ``erased_mask``.

BCH code
--------

Field and code
~~~~~~~~~~~~~~

``GF(2^m)`` is built on the primitive polynomials ``x^13 + x^4 + x^3 + x + 1``,
``x^14 + x^10 + x^6 + x + 1`` and ``x^15 + x + 1``; ``alpha`` is a root; an element is a
vector whose bit ``i`` is the coefficient of ``alpha^i``. The reference vectors pass the
same polynomial to the galois package explicitly. The generator polynomial of strength
``t`` is ``g_t(x) = LCM(M_1, M_3, ..., M_(2t-1))``, the product of the distinct odd minimal
polynomials; the codec's sub-LFSRs are ``M_1, M_3, ..., M_(2T_MAX-1)`` (the codec chapter
states which of them coincide, if any, in the shipped fields).

Message and parity
~~~~~~~~~~~~~~~~~~

The message is the first ``S + 8`` bytes of the area (data, address tag, CRC):
``k = 8(S + 8)`` bits, taken in stored order, bit 7 of byte 0 first, as the coefficients of
``u(x)`` from ``x^(k-1)`` down to ``x^0``. The parity is
``p(x) = u(x) x^(mt) mod g_t(x)``, stored from the coefficient of ``x^(mt-1)`` down to
``x^0`` in ``P(t)`` bytes, bit 7 first, followed by ``e = 8P(t) - mt`` zero bits in the
low bits of the last byte. The stored area, as a bit stream of ``n' = 8A(t)`` bits, is
therefore ``c(x) x^e`` with ``c(x) = u(x) x^(mt) + p(x)``: itself a codeword of the same
code (``n' <= 2^m - 1``), so the decoder treats the stored stream as the received word
with no shift. Position ``j`` (``0 <= j < n'``) is the coefficient of ``x^j``: stored bit
``n' - 1 - j`` of the area, byte ``(n'-1-j) / 8``, bit ``7 - (n'-1-j) % 8``. Errors in the
``e`` pad bits are stored-bit errors like any other and are corrected.

Lane blocks
~~~~~~~~~~~

A lane consumes the stored stream right-aligned in ``p``-bit blocks: the first block
starts with ``z = (p - n' mod p) mod p`` zero bits (whole bytes, since ``n'`` is a
multiple of 8) and the last block ends with position 0. Block ``b = 0`` is the first in
time; in a block vector, bit ``p-1`` is the earliest bit, so byte ``q`` of the block (the
``q``-th byte in time) sits at bits ``[p-1-8q : p-8-8q]`` (a byte reversal of the buffer's
little-endian word lanes). Leading zeros change no syndrome and no parity.

Decoding
~~~~~~~~

Syndromes ``S_i = r(alpha^i)`` for ``i = 1 .. 2t``; even ones are squares
(``S_2i = S_i^2``). A sector whose syndromes ``S_1 .. S_2t`` are all zero is clean. The
key equation solver runs ``t`` iterations of the inversionless Berlekamp-Massey algorithm
(discrepancies of odd iterations are zero) and returns the reversed error locator
``sigma~(x) = x^v sigma(1/x)``, where ``sigma(x) = prod (1 + X_l x)``, ``X_l = alpha^(j_l)``
and ``v`` is its degree. A degree above ``t`` is uncorrectable. The roots of ``sigma~`` are
the ``X_l`` themselves, so the Chien search evaluates ``sigma~(alpha^j)`` for
``j = 0 .. n'-1`` and needs no offset for the shortened length. A root count that differs
from the degree is uncorrectable. The derivations of the unrolled sub-LFSRs, the basis
transformers and the folded solver are in the codec chapter.

After correction the unit checks: ``CRC-32(data, address tag) == CRC field``, address tag
equal to the expected one, and root count equal to the degree. Any failure makes the sector
uncorrectable (``idn_sres_e`` names the reason). With ``t + 1`` errors a sector is never
delivered as clean or corrected: a miscorrection to another codeword is caught by the CRC
(or the address tag).

NAND PHY interface
------------------

One interface per channel (``phy_req_t`` out, ``phy_rsp_t`` in, core clock). The PHY
itself and the dies are testbench models; this section is their contract.

===========  =====  =================================================================
Signal       Dir    Meaning
===========  =====  =================================================================
ce_n[D]      out    chip enable per die, active low; at most one low at a time
cle          out    the ``we`` beats of this cycle are command beats
ale          out    the ``we`` beats of this cycle are address beats
we[B]        out    write strobe per beat: command, address or data-in byte ``dq[b]``
re[B]        out    read strobe per beat: one data-out byte requested from the die
dq[B][8]     out    bytes driven with ``we`` (beat 0 first in time)
dq_oe        out    the controller drives DQ (required with ``we``)
dqs_oe       out    the controller drives DQS (required with data-in ``we`` beats)
dqs_gate     out    capture window: returned bytes are accepted only while high
rb_n[D]      in     ready/busy per die, open drain, asynchronous to the core clock
dq_valid[B]  in     returned byte ``dq[b]`` is valid (beat 0 first in time)
dq[B][8]     in     returned data-out bytes
===========  =====  =================================================================

``D`` is ``DIES_PER_CH`` and ``B`` is ``PHY_BEATS``. Rules:

* In one cycle ``we`` and ``re`` are never both set; ``cle`` and ``ale`` are never both
  set; command and address cycles carry at most one ``we`` beat each and are spaced by at
  least ``T_CA`` cycles. Data-in cycles may carry up to ``B`` beats (``cle = ale = 0``,
  ``dqs_oe = 1``).
* A data-out byte requested by ``re`` in cycle ``c`` returns ``L`` cycles later, in request
  order, ``L`` fixed per PHY between 2 and ``IDN_PHY_LAT_MAX`` (8). The controller holds
  ``dqs_gate`` high from the first ``re`` cycle until every requested byte has returned;
  bytes returned outside the gate are lost, which the PHY model reports as an error.
* Receive credits: the sequencer issues ``re`` beats only against credits of the PHY
  adapter's receive FIFO, so bytes already in flight always have room; no back-pressure
  exists on ``dq_valid``.
* ``rb_n`` is synchronized in the PHY adapter (two flops); the sequencer sees it late and
  must wait ``T_WB`` after the last command beat before trusting it.
* Timing registers (core cycles) apply as: ``T_CS`` CE low to the first beat; ``T_CH`` last
  beat to CE high; ``T_CA`` between command/address beats; ``T_ADL`` last address beat to
  first data-in beat; ``T_WHR`` last command/address beat to first ``re``; ``T_RHW`` last
  ``re`` beat returned to the next ``we``; ``T_CCS`` change-column confirm to first ``re``
  or data-in beat; ``T_RR`` ready to first ``re``; ``T_WB`` last command beat to R/B# or
  status valid; ``T_FEAT`` set/get features busy time (polled as busy). The PHY model
  checks each against the value programmed and reports a violation.

Inter-unit interfaces
---------------------

Handshakes. *valid/ready*: the producer holds ``valid`` and the payload stable until
``ready``; a transfer happens in a cycle with both high; ``ready`` may depend on ``valid``
but ``valid`` never depends on ``ready``. *Credited*: the receiver's queue depth is the
initial credit count; the sender sends only with a credit and the receiver returns one
credit pulse per freed entry. *Pulse*: one-cycle event with no back-pressure; the receiver
always accepts. Every boundary below carries assertions for its handshake.

==========================  ==========================  =========================  ==========
From                        To                          Struct                     Handshake
==========================  ==========================  =========================  ==========
AXI bridge (host side)      host AXI4 slave             ``axi_req_t/axi_rsp_t``    AXI4
AXI master                  AXI bridge (core side)      ``axi_req_t/axi_rsp_t``    AXI4
ring fetch, DMA             AXI master read clients     ``mem_req_t``              v/r
AXI master                  read clients                ``mem_rdat_t``             v/r
completion writer, DMA      AXI master write clients    ``mem_req_t, mem_wdat_t``  v/r
AXI master                  write clients               ``mem_wrsp_t``             v/r
APB bridge                  register file               ``idn_reg_req_t/rsp_t``    v/r
front end                   die scheduler               ``idn_cmd_t``              credit/die
die scheduler               buffer manager              ``idn_res_req_t/rsp_t``    v/r
die scheduler               DMA                         ``idn_prog_fetch_t``       v/r
die scheduler               channel sequencer           ``idn_op_t``               v/r
channel sequencer           scheduler, recovery         ``idn_op_ev_t``            pulse
PHY adapter                 codec                       ``idn_dec_job_t``          v/r
DMA                         codec                       ``idn_enc_job_t``          v/r
codec                       recovery engine             ``idn_sec_res_t``          v/r
codec                       DMA                         ``idn_enc_done_t``         v/r
recovery engine             DMA                         ``idn_deliver_t``          v/r
DMA                         recovery engine             ``idn_dma_ev_t``           v/r
DMA                         front end (tag table)       tag / ``idn_sgl_t``        v/r
recovery engine             completion writer           ``idn_cpl_req_t``          v/r
buffer clients              buffer manager              ``buf_req_t/buf_rsp_t``    v/r + rsp
buffer clients              buffer manager (free)       ``idn_free_req_t``         v/r
==========================  ==========================  =========================  ==========

Memory clients of the AXI master
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request names a bus-aligned address, a length of 1 to ``4096 / (AXI_DW/8)`` beats and a
24-bit context that the master returns unchanged. The master splits a request at 4 KiB
boundaries and at 256 beats, gives each AXI transaction its own ID from a free pool (32
read IDs, 16 write IDs), and returns read data per client with the beat index within the
request, so a client can place out-of-order data directly (the DMA writes it into the
buffer slot recorded for the context). Read data of one request may interleave with other
requests' data but its own beats come in order. A write client sends ``beats`` data beats
after its request is accepted, in request order; the master returns one ``mem_wrsp_t`` per
request after all its AXI write responses, with ``err`` set when any was SLVERR or
DECERR. A read beat with SLVERR or DECERR carries ``err``.

Buffer client port
~~~~~~~~~~~~~~~~~~

Each client has one request port (``buf_req_t``, valid/ready: slot, word index, write
enable, write data) and one response output (``buf_rsp_t`` with a valid, no ready). Words
are ``AXI_DW`` bits; word ``w`` of a slot holds bytes ``w*AXI_DW/8 ..`` of the sector area
(byte 0 in the low bits). Read responses return in request order, a fixed number of cycles
after the grant; a client issues a read only when it has room for the response. Writes are
whole words; the last word of an area is padded with zero bytes by its writer. The slot
holds ``idn_slot_words(CFG)`` words (19 datacenter, 67 boot).

Buffer reservation and slot chains
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reservation (``idn_res_req_t``: count of slots, program flag) is granted whole or not at
all, in arrival order, when the free list holds ``count`` slots and, for a program, the
program quota in force (register ``PROG_QUOTA``, limited to ``BUF_SECTORS`` minus the
largest read reservation) allows them; the scheduler presents only a request that fits the
free count and program room the manager reports. The response names the head of a
chain of ``count`` slots linked in the buffer manager's next table; a client walks the
chain through the manager's next-slot lookup port (slot in, next slot out, valid/ready,
in-order responses). An operation carries one chain (``idn_op_t.head_slot``: its selected
sectors in order, plane 0 first), except a two-plane program merged from two commands,
which carries one chain per command: plane 0's at ``head_slot`` and plane 1's at
``head_slot_p1``. Sector indices (``idn_sect_t``, the address tag and the scrambler seed)
are dense: sector ``i`` of plane ``p`` is ``p * SPP + i``, while the descriptor's sector
mask uses bit ``16p + i``. Slots are freed one at a time (``idn_free_req_t``): read slots by the
DMA after the host write response, program slots by the channel once their data has been
read into the PHY adapter on its way to the die's page register, failed or discarded slots by the recovery engine. A chain that no
client frees (a read that timed out before its data came out) is released whole by the
scheduler (``idn_res_rel_t``: head and count).

Buffer, codec and delivery
~~~~~~~~~~~~~~~~~~~~~~~~~~

A decode job is queued when a codeword has landed in its slot; it carries the zero count,
the expected address tag and the tag and sector index. The codec reads the slot, corrects
it in place and returns ``idn_sec_res_t``; the recovery engine decides delivery
(``idn_deliver_t``) or retry; the DMA writes delivered sectors to host memory (all ones for
an erased sector), frees the slot after the write response and reports
``IDN_DEV_DELIVERED``. For a program, the scheduler reserves the page's slots and sends
``idn_prog_fetch_t``; the DMA reads the host data into the chain, queues one encode job
per sector (the lane writes address tag, CRC and parity into the spare words) and reports
``IDN_DEV_PROG_READY`` after the last ``idn_enc_done_t`` of the tag; the scheduler then
issues the program to the channel. A parity program (XOR control ``xop`` 2) is filled from its XOR
context instead of host memory; a poisoned context ends it with ``IDN_DEV_XOR_POISON`` and
``IDN_DEV_DRAINED`` (no NAND operation, status ``XOR_POISONED``; XOR engine chapter).

A command stopped by an abort or an AXI error ends with a release: after its last delivery
the recovery engine sends an ``idn_deliver_t`` with ``stop_end`` set, and the DMA answers
``IDN_DEV_RELEASED`` once nothing of that tag is in flight. The completion waits for that
answer, so no host write of the command follows its completion. While a tag is stopped, the
DMA starts every fetch or delivery of it in error and frees its slots. An abort of a tag
with no command needs no release: the DMA's stop state of the tag ends when the front end
accepts the tag's next command (the DMA snoops the command output), before any fetch or
delivery of that command can reach the DMA.

Every selected sector of a read attempt has exactly one sector result: an aborted read's
sectors that the channel cut or discarded, or whose decode job came after the abort, are
reported ``DROPPED`` (``idn_dec_job_t.drop``, not decoded), and the recovery engine frees
their slots. An aborted read completes only after all its results, so every slot of it is
freed exactly once and no result of it can reach a later command of the tag. The same
holds for a read that times out after its data output began (a decode job of the attempt
was accepted, or its ``DATA_DONE`` came): it completes ``TIMEOUT`` only after every
selected sector of the attempt has its result, so a channel that times out a read during
its data output gives the sectors it did not land a dropped decode job, as for an abort,
and hands the codec no decode job of a read later than two cycles after that read's
``TIMEOUT`` event leaves it (the recovery engine sees the decode jobs accepted until then).
Today's channel times out an operation only before any of its data comes out: in its busy
phase, or in the wait for R/B# inside its start job.

Unit ports
----------

Each unit's top module, its parameters and its ports. All take ``CFG`` (``idn_cfg_t``) and
the struct types they use as type parameters, ``clk_i`` and the active-low asynchronous
``rst_ni`` of the core clock unless noted. ``X_valid``/``X_ready`` pairs follow the
valid/ready rule; arrays are packed, index = client or channel. ``ctl_i`` is the
``idn_ctl_t`` of the register file; ``abort_valid_i``/``abort_tag_i`` is the abort pulse
broadcast by the register file to every unit that holds commands.

``idn_axi_bridge`` (types ``axi_req_t``, ``axi_rsp_t``)
  ``clk_host_i``, ``rst_host_ni``, ``m_axi_req_o``, ``m_axi_rsp_i`` (host side: the block's
  AXI4 master port); ``clk_core_i``, ``rst_core_ni``, ``s_axi_req_i``, ``s_axi_rsp_o``
  (core side, from the AXI master). One asynchronous FIFO per AXI channel.

``idn_axi_master``
  Types ``axi_*``, ``mem_req_t``, ``mem_rdat_t``, ``mem_wdat_t``, ``mem_wrsp_t``; ``N_RD = 2``,
  ``N_WR = 2``. Read clients ``rd_req_i/valid_i/ready_o``, ``rd_dat_o/valid_o/ready_i`` (client 0
  ring fetch, 1 DMA); write clients ``wr_req_i/valid_i/ready_o``, ``wr_dat_i/valid_i/ready_o``,
  ``wr_rsp_o/valid_o/ready_i`` (client 0 completion writer, 1 DMA); ``axi_req_o``, ``axi_rsp_i``.

``idn_apb_bridge``
  ``clk_host_i``, ``rst_host_ni``, ``apb_req_i`` (``idn_apb_req_t``), ``apb_rsp_o``;
  ``clk_core_i``, ``rst_core_ni``, ``reg_req_o/valid_o/ready_i`` (``idn_reg_req_t``),
  ``reg_rsp_i/valid_i`` (``idn_reg_rsp_t``).

``idn_regs``
  ``reg_req_i/valid_i/ready_o``, ``reg_rsp_o/valid_o``; ``ctl_o`` (``idn_ctl_t``),
  ``fetch_en_o``, ``ring_regs_o[NUM_SQ]`` (``idn_ring_regs_t``), ``ring_stat_i[NUM_SQ]``
  (``idn_ring_stat_t``), ``abort_valid_o``, ``abort_tag_o``; ``err_ev_i[2]`` with
  ``err_ev_valid_i[2]`` (0 front end, 1 recovery engine; ``idn_err_ev_t`` pulses);
  ``cpl_ev_i``/``cpl_ev_valid_i`` (``idn_cpl_ev_t`` pulse); ``dq_busy_i[NUM_CH]`` (level,
  one per channel per cycle); ``idle_i``; ``irq_cpl_o``, ``irq_err_o`` (core domain levels;
  the top synchronizes them into the host clock).

``idn_fe`` (front end; ``mem_*``)
  Fetch read client ``rd_req_o/valid_o/ready_i``, ``rd_dat_i/valid_i/ready_o``; completion
  write client ``wr_req_o/...``, ``wr_dat_o/...``, ``wr_rsp_i/valid_i/ready_o``;
  ``fetch_en_i``, ``ring_regs_i[NUM_SQ]``, ``ring_stat_o[NUM_SQ]``; ``cmd_o``/``cmd_valid_o``
  (``idn_cmd_t``, to the scheduler and snooped by the recovery engine) with
  ``cmd_credit_i[NUM_DIES]`` (one pulse per freed die queue entry; initial credits
  ``DIE_Q_DEPTH`` per die); ``cpl_req_i/valid_i/ready_o`` (``idn_cpl_req_t``);
  ``sgl_tag_i/sgl_valid_i/sgl_ready_o`` and ``sgl_o/sgl_valid_o`` (``idn_sgl_t``, in order,
  no back-pressure on the response); ``abort_*``; ``err_ev_o/valid_o``;
  ``cpl_ev_o/valid_o``; ``busy_o`` (any tag busy). The front end owns tag allocation: a tag
  is busy from fetch until its completion's write response.

``idn_sched`` (die scheduler)
  ``cmd_i/cmd_valid_i``, ``cmd_credit_o[NUM_DIES]``; ``op_o[NUM_CH]/op_valid_o/op_ready_i``
  (``idn_op_t``); ``seq_room_i[NUM_DIES]`` (level per die, from the channels' ``die_room_o``:
  the die's pending register in its sequencer is empty); ``op_ev_i[NUM_CH]/op_ev_valid_i``
  (pulses from the channels);
  ``land_i[NUM_CH]`` (one pulse per sector a channel landed: its decode job taken);
  ``rec_ev_o/valid_o/ready_i`` (``idn_op_ev_t``: every channel event, plus ``CUT`` events,
  to the recovery engine, with the global die in ``tag``-matching context); ``retry_i``
  /``retry_valid_i``/``retry_ready_o`` (``idn_retry_req_t``); ``res_req_o/valid_o/ready_i``,
  ``res_rsp_i/valid_i/ready_o``; ``buf_free_i``, ``buf_prog_room_i`` (levels from the
  buffer manager); ``res_rel_o/valid_o/ready_i`` (``idn_res_rel_t``: chain releases);
  ``prog_fetch_o/valid_o/ready_i``; ``prog_ready_tag_i``
  /``prog_ready_valid_i``/``prog_ready_err_i`` (pulse from the DMA; ``err``: the fetch
  failed or was aborted, the DMA has freed the chain and the operation is cut);
  ``ctl_i``, ``abort_*``.
  ``rec_ev_o`` carries the global die index in field ``ldie`` widened by the channel: the
  recovery engine matches events by tag, and within a read by the attempt that the channel
  echoes from the operation (``retry`` and ``retry_idx`` of ``idn_op_ev_t``), so that a late
  event of one retry attempt is never taken for the next. A done request
  (``idn_retry_req_t.done``) with ``restore`` set makes the scheduler restore the default read
  level even when the retry feature address was disabled in the meantime.

``idn_chan``
  One channel: ``idn_seq`` and ``idn_phy``; types ``buf_req_t``, ``buf_rsp_t``,
  ``phy_req_t``, ``phy_rsp_t``; parameter ``CH``, the channel index. Ports
  ``op_i/valid_i/ready_o``, ``die_room_o[DIES_PER_CH]`` (pending register of each die
  empty), ``op_ev_o/valid_o``; ``phy_req_o``, ``phy_rsp_i``; buffer port
  ``buf_req_o/valid_o/ready_i``, ``buf_rsp_i/valid_i``; next-slot lookup
  ``nxt_slot_o/valid_o/ready_i``, ``nxt_rsp_i/valid_i`` (``idn_slot_t``); ``free_o``
  /``free_valid_o``/``free_ready_i`` (``idn_free_req_t``, program slots);
  ``dec_job_o/valid_o/ready_i`` (``idn_dec_job_t``); ``ctl_i``, ``abort_*``;
  ``dq_busy_o``.

``idn_buf`` (buffer manager; ``buf_req_t``, ``buf_rsp_t``)
  Client ports ``req_i[N_CLI]/valid_i/ready_o``, ``rsp_o[N_CLI]/rsp_valid_o`` with
  ``N_CLI = NUM_CH + NUM_LANES + 3``: clients ``0..NUM_CH-1`` channels,
  ``NUM_CH..NUM_CH+NUM_LANES-1`` codec lanes, then the correction unit, the DMA read port
  and the DMA write port. ``res_req_i/valid_i/ready_o``, ``res_rsp_o/valid_o/ready_i``;
  next-slot lookups ``nxt_slot_i[NUM_CH+1]/valid_i/ready_o``, ``nxt_rsp_o/valid_o``
  (channels, then the DMA); frees ``free_i[NUM_CH+2]/valid_i/ready_o`` (channels, DMA,
  recovery engine); chain releases ``rel_i/valid_i/ready_o`` (``idn_res_rel_t``, from the
  scheduler); ``ctl_i``; ``free_count_o``, ``prog_room_o``.

``idn_codec``
  Types ``buf_req_t``, ``buf_rsp_t``, ``syn_job_t``, ``loc_job_t``, ``err_blk_t``. Ports
  ``dec_job_i[NUM_CH]/valid_i/ready_o``, ``enc_job_i/valid_i/ready_o``; buffer ports
  ``buf_req_o[NUM_LANES+1]/valid_o/ready_i``, ``buf_rsp_i/valid_i`` (lanes, then the
  correction unit); ``sec_res_o/valid_o/ready_i``, ``enc_done_o/valid_o/ready_i``;
  ``ctl_i``, ``abort_*``.

``idn_dma`` (``mem_*``, ``buf_req_t``, ``buf_rsp_t``)
  AXI read client ``rd_*`` and write client ``wr_*`` (as the front end's); buffer read port
  and write port ``bufr_*``, ``bufw_*``; next-slot lookup ``nxt_*``; ``free_o/...``;
  ``prog_fetch_i/valid_i/ready_o``; ``enc_job_o/valid_o/ready_i``,
  ``enc_done_i/valid_i/ready_o``; ``prog_ready_tag_o/valid_o/err_o`` (pulse to the scheduler);
  ``deliver_i/valid_i/ready_o``; ``dma_ev_o/valid_o/ready_i`` (to the recovery engine);
  ``sgl_tag_o/valid_o/ready_i``, ``sgl_i/valid_i``; ``abort_*``; ``cmd_valid_i``,
  ``cmd_tag_i`` (snoop of the front end's command output).

``idn_rec`` (recovery engine)
  ``cmd_i/cmd_valid_i`` (snoop, always accepted); ``dec_job_i/dec_land_i`` (snoop of the
  decode jobs each channel hands the codec, one per channel and cycle);
  ``sec_res_i/valid_i/ready_o``;
  ``ev_i/valid_i/ready_o`` (from the scheduler); ``dma_ev_i/valid_i/ready_o``;
  ``deliver_o/valid_o/ready_i``; ``free_o/valid_o/ready_i``; ``retry_o/valid_o/ready_i``;
  ``cpl_req_o/valid_o/ready_i``; ``err_ev_o/valid_o``; ``ctl_i``, ``abort_*``.

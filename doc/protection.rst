Data-path protection
====================

The architecture (Beyond the requirements: Data-path protection) puts SECDED on every RAM
that holds sector data for more than a cycle: the buffer, the XOR contexts, the DMA's
stream storage and the AXI bridge's data storage. This chapter fixes the code, the
codeword size and the check-bit storage of each of those RAMs, the behaviour on errors and
the registers. The control RAMs (descriptor prefetch, tag table, command store, recovery
tables) get parity or SECDED under the same architecture section and are not in this
chapter yet.

.. contents::
   :local:

Built in this version
---------------------

Only the cells: ``idn_secded_enc`` and ``idn_secded_dec`` with ``idn_secded_pkg`` (common
cells chapter), their unit test ``cells_secded`` and their proof ``idn_secded.sby``. No RAM
is protected yet: no check bits are stored, nothing is counted, no status or interrupt
is raised and none of the registers below exists. Everything after the section "Code" is
the plan that the wiring follows; its figures are computed from the RAM wrapper's selection
rule by hand, not measured (no ``make synth`` run has the check bits yet).

Code
----

Hsiao code (odd-weight columns), not the extended Hamming code. Both need the same check
bits (8 for 64 data bits). Extended Hamming adds an overall parity bit over the whole
codeword: that bit's syndrome is an XOR of all 72 bits (seven levels of two-input XOR) and
the matrix has more ones. In the Hsiao code every column has odd weight, so a single error
gives an odd-weight syndrome and a double error a non-zero even one without any whole-word
parity; taking the lightest columns first gives the fewest ones (208 for 64 + 8, 26 data
bits per row), and keeping the rows balanced gives every syndrome bit the same depth (27
inputs, five levels).

Matrix
  For ``K`` data bits, ``R`` check bits: the smallest ``R`` with ``2^(R-1) - R >= K``
  (the number of odd-weight columns of weight three or more). Check bit ``i`` has the unit
  column ``i``. Data bit ``j``, in order from 0, takes among the unused columns of the
  smallest odd weight (3, 5, ...) that still has unused columns the one whose set rows have
  the smallest sum of the row weights so far (ones per row over the data columns already
  taken); a tie goes to the smallest column value (row ``i`` is bit ``i`` of the value).

================  =====  =====  =================  =================================
data bits ``K``   ``R``  rows   data bits per row  syndrome depth (two-input XOR)
================  =====  =====  =================  =================================
8                 5      5      4 or 5             3
16                6      6      8                  4
32                7      7      13 or 14           4
64                8      8      26                 5
================  =====  =====  =================  =================================

The row weights and depths are printed by ``cells_secded`` from its model of the matrix
(which checks the rows are within one of each other).

Encoding and decoding
  Check bits: per row, the XOR of the data bits whose column has a one in that row. The
  syndrome is the stored check bits XOR the check bits of the stored data; zero: clean;
  equal to a data column: that bit is corrected; a unit vector: a check bit was wrong, the
  data is good; anything else: uncorrectable. The data is stored as it is, the check bits
  beside it.

Codeword size
  64 data + 8 check bits (``CW_DATA_W = 64``) on every data RAM: the buffer word is 512
  bits (datacenter) or 64 (boot), a multiple of 64 in both. 128 + 9 would save 64 - 36 =
  28 bits per 512-bit word but the buffer bank still needs the same macro columns (below),
  corrects one error per 128 bits instead of per 64, and its syndrome bit would be a
  54-input XOR (six levels). The cells stop at 64 data bits per codeword (common cells
  chapter).

Check bits per RAM
------------------

The wrapper ``idn_ram_sp`` tiles a word from one macro type, chosen for the smallest area
(``idn_ram_pkg``); arrays up to 4,096 bits are flops. Rule for the check bits: they are
part of the data's word, in the same macro type, where they fill whole columns of that
macro; otherwise they are a parallel ``idn_ram_sp`` (same address, same request) of their
own, with its own macro choice. Macro counts per bank; areas are the platform's macro
areas as in ``idn_ram_pkg`` (the same units), computed by hand from that rule.

===================  ==============  ============================  =============================
RAM (per bank)       data            today                         with check bits
===================  ==============  ============================  =============================
buffer, datacenter   1,824 x 512     120 x ``fakeram7_128x64``     word 576 (8 x (64 + 8)):
                                     (8 columns, 15 rows)          135 x ``fakeram7_128x64``; the
                                                                   64 check bits are one more
                                                                   64-bit column (+12.5 %)
buffer, boot         536 x 64        5 x ``fakeram7_128x64``       parallel 536 x 8: 9 x
                                                                   ``fakeram7_64x21`` (55,539
                                                                   against 180,575 for the data)
XOR, datacenter      1,024 x 512     8 x ``fakeram7_256x256``      parallel 1,024 x 64: 8 x
                                                                   ``fakeram7_256x32`` (280,896
                                                                   against 2,234,400)
XOR, boot            256 x 64        2 x ``fakeram7_256x32``       parallel 256 x 8: flops (2,048
                                                                   bits)
===================  ==============  ============================  =============================

Alternatives computed and not taken: for the boot buffer a single 536 x 72 array would tile
from 27 x ``fakeram7_64x25`` (212,382, about 10 % less than data and parallel check bits,
236,114); for the datacenter XOR banks a single 1,024 x 576 array would take 72 x
``fakeram7_256x32`` (2,528,064, 0.5 % more than the parallel form). The boot figure is a
reason to revisit the rule when the buffer is wired.

DMA stream storage
  The program and delivery stream FIFOs (``idn_fifo`` with ``USE_RAM``, two-port wrapper)
  hold a buffer word and its stream fields (context, sector, word, last). The buffer
  word's check bits (``AXI_DW / 8``) are stored with it; at 512 bits they are one more
  64-bit column of the 64-bit register-file macros. The stream fields are control and go
  with the control RAMs. The boot mapping is fixed when the FIFOs are wired.

AXI bridge storage
  The W and R FIFOs of the clock-domain bridge (577 and 520 bits at 512) carry the data
  word's 64 check bits in the same entry (641 and 584 bits). The platform has no
  dual-clock macro, so on ASAP7 this storage is flops and the check bits are flops too; an
  integrator's dual-clock macro takes the wider word.

End to end
  A word that moves unchanged from one protected storage to the next keeps its check bits
  (the buffer's check bits travel with a delivery word through the DMA and the bridge to
  the AXI port, and a program word's from the bridge to the buffer), so an error anywhere on
  the way is caught by the last decoder. A word is decoded where it is used or changed: the
  XOR accumulate, the codec, the AXI port. Each decoder is ``idn_secded_dec`` with
  ``PIPE = 1`` after the RAM's read data.

Errors
------

As the architecture says:

* A single error is corrected on the read path; the word goes on corrected, and the
  corrected counter of that RAM counts it (one count per codeword).
* An uncorrectable error in sector data fails the command that owns the sector with a
  data-integrity completion status: the sector is never delivered to host memory as good
  and never programmed as good. The status code is to be added to the completion statuses
  (interfaces chapter) when the first RAM is wired.
* An uncorrectable error in a control RAM is fatal: error interrupt, no new commands,
  firmware reset (the control-RAM part, not in this chapter yet).
* The first error of each RAM since its log was cleared records the address and the
  syndrome.

The corrected-bit count and refresh flag of the completion (architecture, same section)
count the NAND bits that BCH corrected, not SECDED events.

Registers to come
-----------------

Offsets are provisional (a free range of the register map) and none of these exists in
this version. RAM index ``n``: 0 buffer, 1 XOR contexts, 2 DMA program stream, 3 DMA
delivery stream, 4 AXI W, 5 AXI R.

==================  =================  ====  =======================================================
Offset              Name               Type  Fields
==================  =================  ====  =======================================================
0x0800 + 0x10*n     ECC_CE_COUNT[n]    RO    [31:0] corrected codewords of RAM n (saturates); a write
                                             to ECC_CTRL clears
0x0804 + 0x10*n     ECC_UE_COUNT[n]    RO    [31:0] uncorrectable codewords of RAM n (saturates)
0x0808 + 0x10*n     ECC_FIRST_ADDR[n]  RO    [23:0] word address (bank and row) of the first error,
                                             [30:24] codeword in the word, [31] valid
0x080C + 0x10*n     ECC_FIRST_SYN[n]   RO    [8:0] syndrome of the first error, [16] uncorrectable
0x0880              ECC_CTRL           RW    [0] clear the counters and first-error logs (self-clearing)
0x0884              ECC_INJ_CTRL       RW    [2:0] RAM n; [12:4] first bit position in the codeword
                                             (data bits 0..63, check bits 64..71); [13] invert a
                                             second bit; [24:16] second bit position; [31] armed
0x0888              ECC_INJ_COUNT      RW    [15:0] writes of RAM n still to inject into (counts down;
                                             ``armed`` falls at zero)
==================  =================  ====  =======================================================

Injection inverts the chosen bit or bits of codeword 0 of each of the next ``n`` words
written to the chosen RAM after encoding, so a read sees one (corrected) or two
(uncorrectable) errors.

Verification
------------

Done: ``cells_secded`` and ``idn_secded.sby`` (common cells chapter, ``idn_secded_enc``,
``idn_secded_dec``). To come with the wiring: per RAM, injection through the registers of
one and two errors on random words with the counters, first-error logs, the corrected data
and the data-integrity status checked in the unit benches and the top bench.

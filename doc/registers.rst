Registers
=========

APB4 slave in the host clock domain, 16-bit byte address, 32-bit registers, word aligned.
The APB bridge carries one transfer at a time to the register file in the core domain
(request/acknowledge handshake), so every access takes a few cycles of both clocks.
``PSLVERR`` answers an unmapped address or a write to a read-only register; ``PSTRB``
byte enables apply to writes. Access types: RW read/write, RO read-only, W1C write one to
clear, WO write-only (reads return zero), RWS doorbell (write sets, read returns the
value). Reset values are in hexadecimal unless noted. The register file is ``idn_regs``
(decode, read multiplexer, control, ring, regulator, table and abort registers) with
``idn_regs_irq`` (interrupt status and mask, coalescing, error log, command and DQ-busy
counters).

Global registers
----------------

========  =================  ====  ============  ==============================================
Offset    Name               Acc   Reset         Fields
========  =================  ====  ============  ==============================================
0x0000    ID                 RO    494E4401      block identity ``IDN`` and version 1
0x0004    CFG0               RO    config        [7:0] channels, [15:8] dies per channel,
                                                 [23:16] T_MAX, [31:24] GF m
0x0008    CFG1               RO    config        [15:0] sector bytes, [31:16] bytes of one
                                                 plane's page / 8
0x000C    CFG2               RO    config        [15:0] tags, [31:16] buffer slots
0x0010    CFG3               RO    config        [15:0] AXI data width, [23:16] lanes,
                                                 [31:24] solvers
0x0020    CTRL               RW    00000002      [0] EN: fetch enabled; [1] SCR_EN: scrambler
                                                 enabled; [2] SUSP_EN: program/erase suspend
                                                 allowed (also needs the opcodes)
0x0024    STATUS             RO    00000001      [0] idle: no command in the block;
                                                 [11:8] SQ stopped; [15:12] CQ stopped
0x0028    ERASED_THRESH      RW    00000040      [13:0] zero bits at or below which a sector
                                                 is erased
0x002C    PROG_QUOTA         RW    BUF/2         [9:0] slots that programs and copybacks
                                                 may hold, at
                                                 most BUF - PLANES x SPP (a full-page read
                                                 always fits: 352 datacenter, 8 boot) and
                                                 at least PLANES x SPP (a two-plane
                                                 full-page program fits: 32 datacenter, 8
                                                 boot); a value outside these bounds is
                                                 refused (the register keeps its value)
                                                 and sets QUOTA_ERR
0x0030    ADDR_FMT           RW    00000008      [3:0] PB: page bits of the row address
0x0034    SUSP_CTRL          RW    040003E8      [23:0] minimum run time of a program or
                                                 erase before a suspend (cycles since the
                                                 operation was issued to the channel, its
                                                 data input included, or since its resume;
                                                 1000); [27:24] suspends allowed per
                                                 operation (4)
0x0040    IRQ_STATUS         W1C   0             [0] CPL: coalesced completion interrupt;
                                                 [8] SQ_FETCH_ERR; [9] CQ_WRITE_ERR;
                                                 [10] TAG_BUSY; [11] CH_RESET: a channel was
                                                 reset after a die timeout; [12] QUOTA_ERR:
                                                 a PROG_QUOTA write was refused;
                                                 [13] XOR_POISON: an XOR context was
                                                 poisoned
0x0044    IRQ_MASK           RW    0             same bits; 1 enables the bit onto its line
                                                 (bit 0 onto the completion interrupt, bits
                                                 [13:8] onto the error interrupt)
0x0048    IRQ_COAL_COUNT     RW    00000001      [15:0] completions (with the interrupt
                                                 flag) that raise CPL
0x004C    IRQ_COAL_TIMEOUT   RW    0             [31:0] cycles after the first uncounted
                                                 completion that raise CPL; 0 disables
0x0050    ERR_LOG0           RO    0             [7:0] tag, [9:8] ring, [15:10] zero,
                                                 [31:16] ring index of the last logged error
0x0054    ERR_LOG1           RO    0             [7:0] error code (1 tag busy, 2 SQ fetch
                                                 AXI error, 3 CQ write AXI error, 4 die
                                                 timeout), [15:8] die (code 4; zero for the
                                                 other codes)
0x0058    ABORT              WO    0             [7:0] tag: abort the command with this tag
0x0060    CMD_COUNT[0..4]    RO    0             completed commands per class: 0x60 reads
                                                 (raw reads and XOR read-outs included),
                                                 0x64 programs (raw programs and copybacks
                                                 included), 0x68 erases, 0x6C other
                                                 (undefined opcodes included),
                                                 0x70 completed with a non-OK status
0x0080    DQ_BUSY[0]         RO/W  0             channel 0: core cycles with the DQ bus busy
                                                 (wraps); a read returns the count, a write
                                                 clears all the DQ_BUSY counters and is
                                                 answered without PSLVERR
0x0084    DQ_BUSY[1..7]      RO    0             channels 1 to 7: as DQ_BUSY[0], read-only
========  =================  ====  ============  ==============================================

Rings
-----

Submission ring ``r`` at ``0x0100 + 0x20*r``, completion ring ``r`` at
``0x0200 + 0x20*r``.

=======  ============  ====  =========  =================================================
Offset   Name          Acc   Reset      Fields
=======  ============  ====  =========  =================================================
+0x00    SQ_BASE_LO    RW    0          [31:6] base address bits [31:6]; [5:0] zero
+0x04    SQ_BASE_HI    RW    0          [15:0] base address bits [47:32]
+0x08    SQ_SIZE       RW    0          [4:0] SIZE: 2^SIZE entries, 0 disables
+0x0C    SQ_TAIL       RWS   0          [15:0] tail doorbell
+0x10    SQ_HEAD       RO    0          [15:0] next entry the block fetches
+0x14    SQ_WEIGHT     RW    1          [7:0] weighted round-robin weight, 1..255
+0x18    SQ_CTRL       RW    0          [0] STOPPED: set by an AXI error on a fetch;
                                        write 0 to restart
+0x00    CQ_BASE_LO    RW    0          [31:6] base bits [31:6]
+0x04    CQ_BASE_HI    RW    0          [15:0] base bits [47:32]
+0x08    CQ_SIZE       RW    0          [4:0] SIZE
+0x0C    CQ_HEAD       RWS   0          [15:0] head doorbell
+0x10    CQ_TAIL       RO    0          [15:0] next entry the block writes
+0x14    CQ_CTRL       RW    0          [0] STOPPED: set by an AXI error on a completion
                                        write; write 0 to restart
=======  ============  ====  =========  =================================================

Bandwidth regulators
--------------------

Regulator of submission ring ``r`` at ``0x0300 + 0x20*r``, and one global word. All reset
to zero: both buckets of every ring disabled. Formats, charges and the bound are in the
front-end chapter (bandwidth regulators).

=======  ==============  ====  =========  ==============================================
Offset   Name            Acc   Reset      Fields
=======  ==============  ====  =========  ==============================================
+0x00    BKT_CTRL        RW    0          [0] RD_EN: read bucket enabled; [1] WR_EN:
                                          program bucket enabled
+0x04    RD_RATE         RW    0          [23:0] read bucket rate: bytes per core cycle,
                                          unsigned, 16 fraction bits ([23:16] integer)
+0x08    RD_BURST        RW    0          [23:0] read bucket burst limit, bytes
+0x0C    WR_RATE         RW    0          [23:0] program bucket rate, as RD_RATE
+0x10    WR_BURST        RW    0          [23:0] program bucket burst limit, bytes
0x0380   NODATA_CHARGE   RW    0          [15:0] bytes charged to a command without data
                                          (erase: program bucket; reset, read ID, read
                                          status, set and get features: read bucket)
=======  ==============  ====  =========  ==============================================

Offsets +0x14 to +0x1C of a ring's regulator window are unmapped (``PSLVERR``). A write
takes effect in the front end a few cycles after the register file has it; rates and
burst limits may be changed while the ring runs.

NAND opcodes and timing
-----------------------

Opcode table entry ``i`` (``idn_opt_e``) at ``0x0400 + 4*i``: [7:0] opcode, [8] enable.
Reset values are the common ONFI opcodes with the enable set; ``SUSPEND`` (20),
``RESUME`` (21) and ``RETRY_FADDR`` (22, the read-retry feature address) reset to zero
with the enable clear and stay disabled until written.

== ============ ===  == ============ ===  == ============ ===
i  entry        val  i  entry        val  i  entry        val
== ============ ===  == ============ ===  == ============ ===
0  RESET        FF   8  READ_2PLANE  32   16 ERASE_1      60
1  READ_ID      90   9  CHG_COL_1    05   17 ERASE_2      D0
2  READ_STATUS  70   10 CHG_COL_2    E0   18 SET_FEAT     EF
3  READ_STAT_EN 78   11 CHG_COL_EN   06   19 GET_FEAT     EE
4  READ_1       00   12 PROG_1       80   20 SUSPEND      --
5  READ_2       30   13 PROG_2       10   21 RESUME       --
6  CACHE_SEQ    31   14 PROG_2PLANE  11   22 RETRY_FADDR  --
7  CACHE_END    3F   15 CACHE_PROG   15   23 CHG_WCOL     85
== ============ ===  == ============ ===  == ============ ===

NAND timings, [15:0] core cycles each, at ``0x0500 + 4*i``:

== ============ ======= =========================================================
i  name         reset   meaning
== ============ ======= =========================================================
0  T_CA         4       spacing of command and address beats
1  T_ADL        60      last address beat to first data-in beat
2  T_WHR        48      last command/address beat to first data-out request
3  T_RHW        40      last data-out byte to next command beat
4  T_CCS        80      change-column confirm to data
5  T_WB         40      last command beat to R/B# or status valid
6  T_RR         8       ready to first data-out request
7  T_CS         8       CE# low to first beat
8  T_CH         2       last beat to CE# high
9  T_FEAT       400     set/get features busy time
10 POLL_FIRST_R 3000    read: first status poll after confirm
11 POLL_FIRST_P 8000    program: first status poll
12 POLL_FIRST_E 8000    erase: first status poll
13 POLL_INT     64      interval between status polls
14 T_RST        4000    channel reset wait per die after the reset command
== ============ ======= =========================================================

Timeouts, [31:0] core cycles, at ``0x0540 + 4*i``: 0 read (400000), 1 program (4000000),
2 erase (16000000), 3 reset (400000), 4 other operations (40000). An operation still busy
after its limit completes with ``TIMEOUT`` and resets its channel.

XOR contexts
------------

Context ``c`` at ``0x0700 + 4*c``, one word per context of the configuration (four in
datacenter, one in boot); the words of contexts the configuration does not have are
unmapped (``PSLVERR``).

=======  ============  ====  =========  =================================================
Offset   Name          Acc   Reset      Fields
=======  ============  ====  =========  =================================================
+0x00    XOR_CTX       RO    2          [1:0] state: 0 idle, 1 accumulating (accumulates
                                        outstanding), 2 poisoned (until the next clear;
                                        reset leaves every context poisoned, its content
                                        undefined); [2] busy: a clear or read-out of the
                                        context runs; [24:16] outstanding accumulates
=======  ============  ====  =========  =================================================

Read retry
----------

Sixteen entries at ``0x0600 + 4*i``: [31:0] the four parameter bytes P1..P4 (P1 in [7:0])
written by set features to the read-retry feature address before a re-read. ``0x0640``
``RETRY_DEFAULT``: the parameter bytes that restore the die's default read level after a
retry sequence. All reset to zero.

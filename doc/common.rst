Common cells
============

The common cells in ``rtl/common`` are the configuration-independent building blocks of the
controller: FIFOs, clock-domain crossing cells, RAM and clock-gate technology wrappers,
arbiters, a credit counter and small combinational helpers. They take a data type ``T`` or
``WIDTH``/``DEPTH`` parameters instead of the configuration struct. Every cell uses the
house conventions: clock ``clk_i``, active-low asynchronous reset ``rst_ni``, valid/ready
handshakes in which valid stays high and the payload stable until ready, and concurrent
assertions at the end of the module inside ```ifndef SYNTHESIS``. Illegal parameters stop
elaboration with ``$error`` or ``$fatal`` inside an if-generate.

Every clock or reset crossing in the design goes through ``idn_sync``,
``idn_rst_sync``, ``idn_pulse_sync``, ``idn_handshake_sync`` or ``idn_fifo_async``;
every RAM through ``idn_ram_sp``, ``idn_ram_tp`` or (two clocks) ``idn_ram_2clk``; every
clock gate through ``idn_clk_gate``.

.. contents::
   :local:

idn_fifo
--------

Synchronous FIFO of ``DEPTH`` entries of type ``T``.

Parameters
  ``T`` (entry type), ``DEPTH`` (1 or more, any integer, not only powers of two),
  ``FALL_THROUGH`` (0), ``USE_RAM`` (0). ``count_o`` is ``$clog2(DEPTH + 1)`` bits.

Ports
  ``in_valid_i``/``in_ready_o``/``in_data_i`` (push), ``out_valid_o``/``out_ready_i``/
  ``out_data_o`` (pop), ``count_o`` (entries held).

Storage
  ``USE_RAM = 0``: a circular buffer of flops; the pointers wrap at ``DEPTH``.
  ``USE_RAM = 1``: an ``idn_ram_tp`` of ``DEPTH`` words followed by a two-entry flop output
  stage (an ``idn_fifo`` itself). A RAM read is issued only when the output stage will
  have room for its data one cycle later (entries in the stage plus the read in flight,
  minus the pop of the cycle, at most one), so the output sustains one pop per cycle. An
  entry bypasses the RAM when the RAM holds nothing, no read is in flight and the stage
  has room. Use the RAM form for deep FIFOs (above 4,096 bits it maps to macros).

Latency
  Push to ``out_valid_o``: 1 cycle (flops; RAM form with the bypass), 0 cycles with
  ``FALL_THROUGH = 1`` on an empty FIFO (the input is presented at the output and is not
  stored if it is taken in the same cycle), 3 cycles through the RAM.

Handshake
  ``in_ready_o`` is ``count != DEPTH`` from a register: there is no combinational path from
  ``out_ready_i`` to ``in_ready_o``, so a full FIFO does not take a push in the cycle it is
  popped. Consequently ``DEPTH = 1`` without fall-through carries one entry every two
  cycles; depth 2 or more (or depth 1 with fall-through) carries one per cycle.
  ``out_valid_o`` is registered except with ``FALL_THROUGH = 1`` on an empty FIFO.

Assertions
  ``a_count_max`` (count at most ``DEPTH``), ``a_no_push_full`` (a push only below
  ``DEPTH``), ``a_no_pop_empty`` (a pop only with an entry, or a fall-through entry),
  ``a_out_stable`` (output valid and data held while stalled), ``a_in_stable`` (the
  source holds valid and data until ready); in the RAM form ``a_stage_room``,
  ``a_stage_one_source``, ``a_ram_cnt_max``; in the flop form ``a_no_read_empty``.

idn_fifo_async
--------------

Dual-clock FIFO.

Parameters
  ``T``, ``DEPTH`` (power of two, 2 or more), ``STAGES`` (synchronizer flops, 2),
  ``USE_RAM`` (0: flop storage; 1: an ``idn_ram_2clk``).

Ports
  Write domain ``wr_clk_i``, ``wr_rst_ni``, ``wr_valid_i``/``wr_ready_o``/``wr_data_i``;
  read domain ``rd_clk_i``, ``rd_rst_ni``, ``rd_valid_o``/``rd_ready_i``/``rd_data_o``.

Operation
  Each side keeps a binary and a registered Gray pointer of ``log2(DEPTH) + 1`` bits. The
  Gray pointers cross through ``idn_sync``. Full (write Gray pointer equal to the read
  Gray pointer with its two top bits inverted) and empty (read pointer equal to the
  synchronized write pointer) are computed from the next local pointer and registered.
  Both flags are pessimistic: a slot freed or an entry written becomes visible on the far
  side ``STAGES + 1`` cycles later. An entry is stable from the time its write-pointer
  update is seen by the read side until it is popped.

Storage
  ``USE_RAM = 0``: ``rd_data_o`` is a multiplexer over write-domain flops. ``USE_RAM = 1``:
  the entries are in an ``idn_ram_2clk``, read in every read cycle in which the next
  state is not empty (next read Gray pointer different from the synchronized write
  pointer), at the next read pointer; the read register then holds the head entry in the
  cycle ``rd_valid_o`` is high, and without a pop the same word is read again, so the
  output holds while stalled. Latency, full and empty are the same as with flops (checked
  cycle by cycle by ``cells_ram_2clk``). The read address depends on ``rd_ready_i`` of the
  same cycle (pointer increment and compare): the read side's critical path. A word is
  read at least ``STAGES`` read cycles after it was written, so the RAM's overlap rule is
  kept.

Timing
  The Gray pointer paths and the path from the storage to the read side (to
  ``rd_data_o`` with flops, to the RAM's read register with ``USE_RAM = 1``) are the
  crossing paths for timing constraints: a maximum delay below one source period, no hold
  requirement across the domains. A Gray pointer changes at most once per source period;
  the destination samples the old or the new pointer as long as the skew between its bits
  stays below one source period, and a maximum delay of that size bounds the skew. The
  storage read is stable for at least ``STAGES`` read cycles before it is sampled. With
  two clocks of different periods the reference flow bounds both directions by the smaller
  period (integration chapter, Reference flow).

Latency
  Push to ``rd_valid_o``: ``STAGES + 2`` read cycles plus up to one cycle of sampling.

Reset
  Each side has its own asynchronous reset, released in its own domain (through
  ``idn_rst_sync``). Both sides must be reset together: a one-sided reset loses or
  duplicates entries.

Assertions
  Write side: ``a_wr_no_push_full``, ``a_wr_stable``, ``a_wr_level`` (write pointer
  minus synchronized read pointer at most ``DEPTH``). Read side: ``a_rd_no_pop_empty``,
  ``a_rd_stable``, ``a_rd_level`` (synchronized write pointer minus read pointer at most
  ``DEPTH``).

idn_sync
--------

``STAGES``-flop synchronizer (default 2, at least 2) for ``WIDTH`` independent level
signals, reset to ``RESET_VALUE``. Latency ``STAGES`` destination cycles. Each bit is
synchronized separately: a multi-bit value must be Gray coded or held stable until it has
been sampled (as the handshake synchronizer does).

idn_rst_sync
------------

Reset synchronizer with ``STAGES`` flops (default 2): ``rst_no`` falls asynchronously with
``rst_ni`` and rises ``STAGES`` rising edges of ``clk_i`` after ``rst_ni`` rises. The output
is the last flop ANDed with ``rst_ni``, so the assertion is level-sensitive and also
holds in simulation before the first clock edge; the release still comes from the flop
chain only.

idn_pulse_sync
--------------

Toggle-based pulse synchronizer. A one-cycle ``src_pulse_i`` flips a source toggle flop; the
toggle is synchronized into the destination domain, where each change gives a one-cycle
``dst_pulse_o`` (2 to 3 destination cycles later). The destination toggle returns to the
source; ``src_busy_o`` is high from the pulse until it has returned (about
``STAGES + 1`` cycles of each domain). A pulse while ``src_busy_o`` is high is not
transferred and fires ``a_no_pulse_when_busy``: the sender waits for busy low or merges its
events itself. Both resets are asserted together.

idn_handshake_sync
------------------

Two-phase request/acknowledge synchronizer carrying one word of type ``T`` at a time (used by
the APB bridge, one instance per direction).

Source side
  ``src_valid_i``/``src_ready_o``/``src_data_i``. ``src_ready_o`` is high while no word is in
  flight (request toggle equal to the returned acknowledge). A transfer captures the word
  in a source register, which then stays constant until the acknowledge returns, and flips
  the request.

Destination side
  ``dst_valid_o``/``dst_ready_i``/``dst_data_o``. A change of the synchronized request
  copies the source register into a destination register (it has been stable for at
  least ``STAGES`` destination cycles) and raises ``dst_valid_o``; the destination
  transfer flips the acknowledge.

Latency
  ``dst_valid_o`` 3 to 4 destination cycles after the source transfer; ``src_ready_o``
  high again 3 to 4 source cycles after the destination transfer. Measured round trip at
  a 2.0 ns / 2.5 ns clock pair with a ready destination: at most 16 source cycles.

Assertions
  ``a_src_stable``, ``a_dst_stable``, ``a_dst_no_overrun``.

idn_ram_sp and idn_ram_tp
-------------------------

Technology RAM wrappers. ``idn_ram_sp``: one read/write port (``req_i``, ``we_i``,
``addr_i``, ``wdata_i``, ``rdata_o``). ``idn_ram_tp``: one write port (``wr_en_i``,
``wr_addr_i``, ``wr_data_i``) and one read port (``rd_en_i``, ``rd_addr_i``,
``rd_data_o``) on one clock. Parameters ``WIDTH`` and ``DEPTH`` (2 or more). No write mask:
partial writes are read-modify-write in the client.

Timing
  Read latency 1: the read data is valid in the cycle after the read. It is undefined
  after a write or an idle cycle (``idn_ram_sp``), after a cycle without a read or when
  the word read is written in the same cycle (``idn_ram_tp``); the macros do not hold
  their output. The simulation model drives X in those cases (random values with
  Verilator's ``--x-assign unique``), so a client that relies on a held output fails in
  simulation.

Mapping policy
  An array of at most 4,096 bits is a flop array in every build. With
  ``IDN_ASAP7_MACROS`` defined, a larger array is tiled from the ASAP7 macros:
  single-port ``fakeram7_64x21``, ``64x25``, ``64x28``, ``64x256``, ``128x64``,
  ``256x32``, ``256x34``, ``256x256``, ``2048x39`` (depth x width; ports ``clk``, ``ce_in``,
  ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``) and two-port ``fakeregfile_32x46``,
  ``64x64``, ``128x64`` (ports ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``,
  ``wmask_in``, ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``; both clocks tied to
  ``clk_i``, the mask to all ones). ``idn_ram_pkg::idn_ram_pick`` chooses at elaboration
  the macro whose tiling has the smallest total outline area (then the fewest macros):
  columns split the word (the last column padded), rows split the address range and
  are selected by the upper address bits; only the addressed row is enabled, and the row
  of a read is registered to select the read data one cycle later. Without the define
  every array stays a behavioural array (the default lint and elaboration builds).
  ``dv/common/macro_models`` holds simulation models of the macros (generated by
  ``gen_macro_models.py``) for the macro-build test.

Assertions
  Address within ``DEPTH`` on every access.

idn_ram_2clk
------------

Two-clock two-port RAM wrapper: one write port in the write clock domain (``wr_clk_i``,
``wr_en_i``, ``wr_addr_i``, ``wr_data_i``) and one read port in the read clock domain
(``rd_clk_i``, ``rd_en_i``, ``rd_addr_i``, ``rd_data_o``). Parameters ``WIDTH`` (1 or
more) and ``DEPTH`` (2 or more). No reset, no write mask.

Timing
  Read latency 1 read cycle. The read data is undefined after a read cycle without a read
  and when the word read was written after the previous read clock edge (write and read
  overlap in a real macro); the simulation model drives X in both cases (it keeps the time
  of each word's last write). The client keeps a word unwritten for at least one read
  cycle before it is read.

Mapping
  The body is the technology-independent array: one register per word with its own write
  enable (a packed array, so synthesis keeps flops and infers no memory) and a read
  register in the read domain. An integrator maps it to a dual-clock two-port macro of the
  target library. The ASAP7 platform has no dual-clock RAM, so every build of this flow
  keeps it in flops, also with ``IDN_ASAP7_MACROS``.

Assertions
  Write and read address within ``DEPTH``.

idn_rr_arb
----------

Round-robin arbiter of ``N`` requesters.

Ports
  ``req_i``, one-hot ``gnt_o`` and its index ``gnt_idx_o``, ``ack_i`` (the grant of the
  cycle is used; ignored without a grant, so it may be the downstream ready itself),
  ``lock_i`` (with ``ack_i``: the transfer continues).

Operation
  The grant is combinational from ``req_i``: the first requester above the last one
  served, else the lowest (a masked and an unmasked lowest-one search). A grant that is
  not acknowledged is held in the next cycle while its requester keeps requesting, so a
  valid/ready multiplexer behind the arbiter keeps its payload stable. An acknowledge with
  ``lock_i`` keeps the grant for the next beat of a multi-beat transfer, also over cycles
  in which the owner does not request; an acknowledge without ``lock_i`` ends the
  transfer and moves the priority past the winner. A requester that keeps its request up
  is served before ``N`` transfers of others end.

Assertions
  ``a_gnt_onehot``, ``a_gnt_to_req``, ``a_gnt_if_req`` (a free arbiter grants when there is
  a request), ``a_req_held`` (a requester keeps its request until acknowledged),
  ``a_fair`` (per requester: fewer than ``N`` transfers of others while it waits).

idn_wrr_arb
-----------

Weighted round-robin arbiter: as ``idn_rr_arb``, with ``weight_i[i]`` (``WEIGHT_W`` bits,
default 8) transfers per turn. The owner of the turn stays in the priority mask until it
has had its weight of transfers (a weight of 0 counts as 1) or stops requesting while
another requester is served; the turn then passes on in order. Weights are read when a
transfer ends and may change at any time. Under full load the requesters share the
transfers in the ratio of their weights (measured 39:78:114:156 for weights 1:2:3:4). A
waiting requester is served within ``(N - 1) * (2^WEIGHT_W - 1)`` transfers of others
(``a_fair``); the other assertions as for ``idn_rr_arb`` plus ``a_owner_onehot``.
``cancel_i`` ends a held or locked grant without counting a transfer, for a client that
locks a grant while it finds out whether the transfer can take place (``a_cancel_held``:
only with a held or locked grant and never with ``ack_i``).

idn_credit_cnt
--------------

Credit counter: ``avail_o`` credits (``$clog2(MAX + 1)`` bits), ``MAX`` after reset.
``take_i`` spends one credit, ``ret_i`` (up to ``MAX_RET`` per cycle, default 1) returns
credits; a take and returns in one cycle are netted. ``avail_o`` and ``has_credit_o`` are
registered: a credit returned in a cycle can be spent in the next one. Assertions:
``a_no_take_without_credit``, ``a_no_overflow`` (returns never exceed the outstanding
credits, so the count never exceeds ``MAX``), ``a_ret_max``, ``a_avail_max``,
``a_has_credit``. The count cannot go below zero because a take needs a credit.

idn_clk_gate
------------

Clock gate: ``clk_o`` follows ``clk_i`` while ``en_i`` or ``test_en_i`` (scan shift) was
high at the end of the preceding low phase. Simulation: a latch transparent while
``clk_i`` is low, ANDed with the clock. Synthesis with ``IDN_ASAP7_MACROS``: the ASAP7
integrated clock gate ``ICGx1_ASAP7_75t_R`` (``CLK``, ``ENA``, ``SE``, ``GCLK``). Synthesis
without it: a flop on the falling edge of ``clk_i`` captures the enable and an AND gate
gates the clock, so the default build has no latch; the enable must then settle by the
falling edge (half a cycle after a rising-edge launch) instead of by the next rising edge.
An enable set in cycle n gates the pulse of cycle n + 1.

Combinational helpers
---------------------

``idn_popcount``
  Number of ones of ``WIDTH`` bits, a balanced adder tree of nested instances.

``idn_lzc``
  ``MODE_LEADING = 0``: trailing zero count, the index of the lowest set bit (find first
  set); ``MODE_LEADING = 1``: leading zero count. ``empty_o`` flags a zero input (the count
  is then zero).

``idn_onehot_to_bin``
  Index of the set bit of a one-hot vector (an OR of the indices of all set bits).
  ``clk_i`` and ``rst_ni`` clock only its assertions: ``a_onehot_in`` (at most one bit
  set) and ``a_bin_set`` (the index names the set bit).

idn_secded_enc, idn_secded_dec
------------------------------

SECDED encoder and decoder (single error corrected, double error detected) for the RAMs
that hold sector data; the code, the codeword size per RAM and the error handling are in
the data-path protection chapter. This version has the cells only: no RAM uses them yet.

Code
  Hsiao code: every column of the parity-check matrix has odd weight, the check-bit
  columns are the unit vectors. ``idn_secded_pkg`` builds the data columns at elaboration
  (``idn_secded_h``: the smallest odd weight first, rows kept balanced; the exact rule is
  in the protection chapter) and gives the check-bit count (``idn_secded_r``); both cells
  call it with the same arguments.

Parameters
  ``DATA_W`` (8 to 512), ``CW_DATA_W`` (codeword data bits, 8 to 64, default 64);
  ``idn_secded_dec`` also ``PIPE`` (0 or 1). A word is ``NCW = DATA_W / K`` codewords of
  ``K = min(CW_DATA_W, DATA_W)`` data bits; ``DATA_W`` must be a multiple of ``K``. ``R``
  check bits per codeword: 5, 6, 7, 8 for ``K`` = 8, 16, 32, 64 (the smallest ``R`` with
  ``2^(R-1) - R >= K``). Illegal values stop elaboration with ``$fatal``. Codewords stop
  at 64 data bits: for 128 the matrix construction exceeds the constant-evaluation step
  limit of the synthesis front end (Yosys ``read_slang``).

Layout
  Codeword ``c`` holds data bits ``c*K`` to ``c*K+K-1`` and check bits ``c*R`` to
  ``c*R+R-1`` of the check vector (``NCW*R`` bits). The data bits are stored as they are
  (systematic code); the check vector is stored beside them.

``idn_secded_enc`` ports
  ``data_i`` (``DATA_W``), ``check_o`` (``NCW*R``); combinational. ``clk_i`` and
  ``rst_ni`` clock only the assertion.

``idn_secded_dec`` ports
  ``valid_i``, ``data_i``, ``check_i`` (the stored word); ``valid_o``, ``data_o``
  (corrected data), ``sec_o`` (per codeword: one error corrected, in a data or a check
  bit), ``ded_o`` (per codeword: uncorrectable, the stored data passed on), ``syndrome_o``
  (per codeword, ``R`` bits). No back-pressure: ``valid_i`` qualifies a word, ``valid_o``
  the outputs.

Decoding
  The syndrome is the stored check bits XOR the check bits of the stored data. Zero: no
  error, no flag. Odd weight and equal to a data column: that data bit is inverted,
  ``sec_o``. A unit vector: a check bit was wrong, the data is right, ``sec_o``. Any other
  non-zero syndrome: ``ded_o``, data as stored. Two errors always give a non-zero even
  syndrome, so they are always flagged; three or more errors may give an odd syndrome
  equal to a column and be miscorrected (the code's limit; ``ded_o`` is set only when the
  syndrome matches no column).

Latency and timing
  ``PIPE = 0``: combinational, ``valid_o`` is ``valid_i``. ``PIPE = 1``: one cycle; the
  stage register (valid reset, data and syndrome loaded only with ``valid_i``) sits after
  the syndrome trees. Logic depth for 64 + 8 (the row weights of the matrix, printed by
  ``cells_secded``: 26 data bits per row): a syndrome bit is an XOR of 27 inputs, five
  levels of two-input XOR; the match of a data column is an 8-input AND (three levels of
  two-input gates) and the correction one XOR; ``sec_o`` an OR of 72 matches (seven
  levels), ``ded_o`` a non-zero syndrome without ``sec_o`` (one more gate). In all about 9
  levels to ``data_o`` and 16 to the flags without the stage; with ``PIPE = 1``, 5 before
  it and 4 (data) or 11 (flags) after it. These are gate levels of the source, not a timing run: no synthesis of the
  cells at the slow corner has been made, so 400 MHz is not yet shown; ``PIPE = 1`` is the
  form meant to follow a RAM's read data.

Assertions
  Encoder: ``a_check_parity`` (each codeword's check bits have the parity of its data
  bits, since every column has odd weight). Decoder, per codeword: ``a_one_flag`` (never
  both flags), ``a_zero_syn_clean`` (zero syndrome: no flag, data unchanged),
  ``a_sec_one_bit`` (a correction inverts at most one data bit), ``a_ded_unchanged`` (an
  uncorrectable word is passed as stored), ``a_even_syn_ded`` (a non-zero even syndrome
  is uncorrectable).

Test
  ``cells_secded`` (``dv/common/tb_cells_secded.sv``): eight encoder-decoder pairs. 64/64
  combinational and staged and 32/32 staged: every single error position of the codeword
  (72 or 39, data and check bits) on 100 random words, every double error on four words
  (2,556 or 741 pairs each) and 5,000 random double errors; 8-bit words
  exhaustive (256 words, no error, all 13 single and all 78 double errors); 16/16 staged,
  96/32 combinational and 512/64 in both forms: 20,000 cycles of random words with zero
  to four errors per codeword, 20 % idle cycles and, staged, a reset in mid-traffic.
  Expected check bits, data, flags and syndromes come from ``cells_secded_model``, which
  builds the matrix from the definition in the protection chapter; in addition no error
  must come out clean, one corrected and two flagged with the stored data, also as
  concurrent assertions. The model's matrix is checked for distinct odd-weight columns and
  rows within one of each other. Three or four errors are checked against the model only.

Proof
  ``dv/formal/idn_secded.sby``: encoder and decoder in series, a free word, zero, one or
  two inverted bits at free positions of the data and check bits; for every word and
  position: no error gives the word and no flag, one error the word and only ``sec_o``,
  two errors in a codeword only ``ded_o`` and the stored data; the check bits' parity.
  Tasks: 16 data bits combinational and staged, 32 data bits in two codewords of 16,
  combinational; k-induction with Bitwuzla (the combinational form has no state, the staged
  form's state is set by the previous cycle's inputs; on an earlier form of the cells, with
  a loop per data bit and row, yices stalled on the 16-bit induction step for more than
  five minutes). Not proved: the widths
  above 32 (simulated only) and the classification of three or more errors.

Verification
------------

Unit tests (``dv/common``, registered as ``cells_*``, one configuration since the cells do not
depend on it) use fixed seeds, a cycle watchdog and expected values from queue or array
models or plain reference loops:

* ``cells_fifo``: eleven FIFOs side by side (flop depths 1 to 5, fall-through depths 1 and
  3, a struct type, RAM-backed depths 2, 7 and 37) under random backpressure on both
  sides, resets in mid-traffic; data order, count, ready and valid checked every cycle;
  one pop per cycle measured in a streaming phase.
* ``cells_fifo_async``: depths 4 and 16 in flops and 16 in a two-clock RAM between 2.0 ns
  and 2.5 ns clocks in both directions, full and empty phases, resets in mid-traffic
  through ``idn_rst_sync``; more than 5,000 words per FIFO checked.
* ``cells_sync``, ``cells_rst_sync``, ``cells_pulse_sync``, ``cells_handshake_sync``:
  exact latency, asynchronous assertion and synchronous release, every pulse or word
  exactly once at two clock ratios.
* ``cells_ram_sp``, ``cells_ram_tp``, ``cells_ram_macro``: random accesses against a
  reference array, the last in the macro build (tiling in rows and columns, and a
  RAM-backed FIFO on macros).
* ``cells_ram_2clk``: ``idn_ram_2clk`` between 2.0 ns and 2.5 ns clocks in both
  directions, random writes and reads against a reference array with the time of each
  word's last write (more than 25,000 reads checked per direction); a flop and a RAM-backed
  ``idn_fifo_async`` of depth 16 driven with the same inputs, equal ``wr_ready_o``,
  ``rd_valid_o`` and data in every cycle, words in order, through full and empty phases
  and resets in mid-traffic (more than 16,000 words per direction).
* ``cells_rr_arb``, ``cells_wrr_arb``: grant against an index-based reference model every
  cycle, with multi-beat locked transfers, pauses between beats, back-to-back requests,
  acknowledges without a grant, weight changes, and a fairness count.
* ``cells_credit_cnt``, ``cells_clk_gate``, ``cells_bits``.

Formal proofs
-------------

``make formal`` (``dv/formal/run_formal.sh``, SymbiYosys, two proofs at a time) runs every
task of every ``.sby`` file in ``dv/formal`` and prints one line per proof with its result,
engine, depth and times; it fails on a failed, undecided or timed-out proof and on a missing
tool. Each block has a wrapper (``<module>_props.sv``) that instantiates it with free inputs
under the environment rules the block's own assertions state (assumed there), with reset in
the first cycle, and one-expression assertions with explicit previous-cycle registers (the
form Yosys reads); the same properties are concurrent assertions at the end of the RTL
module and run in every simulation. Every proof is a full proof (property-directed
reachability, ``abc pdr``, or k-induction, ``smtbmc yices``) unless marked bounded. Small
parameter values keep them fast:

* ``idn_fifo`` (flop depth 4 and 3, fall-through depth 3, RAM-backed depth 5; PDR): count,
  ready, valid, stability and data order against a reference queue.
* ``idn_rr_arb`` (``N = 4``; PDR): one-hot, grant to a requester, work conservation,
  fairness, grant hold and lock.
* ``idn_credit_cnt`` (``MAX = 5``, one and two returns per cycle; k-induction): bounds,
  reference count, step.
* ``idn_wrr_arb`` (``N = 4`` with ``WEIGHT_W = 2``, ``N = 3`` with ``WEIGHT_W = 3``;
  weights free and changing at any time; PDR): one-hot grant only to a requester, a grant
  whenever the arbiter is free and someone requests, one turn owner, an unacknowledged grant
  held, a locked grant only to its owner; ``cancel_i`` frees the arbiter and leaves the turn
  state as it was (no transfer counted); fairness: a waiting requester sees at most
  ``(N - 1) * (2^WEIGHT_W - 1)`` transfers of others, and, while no weight changes, at most
  the sum of the others' weights (0 counting as 1); weights honoured per turn: while ``j``
  waits, ``i`` has at most ``max(weight_i[i], 1)`` transfers, and within its turn the free
  arbiter grants the turn owner while it requests; the index output.
* ``idn_onehot_to_bin`` (``N = 1, 5, 8, 16``; k-induction, combinational): for every one-hot
  input the output is the index of its set bit, zero for a zero input.
* ``idn_fifo_async`` (flop storage; depth 4 and 2 with two synchronizer stages, depth 8
  with three; PDR): both clocks are free inputs of the solver's global step (SymbiYosys
  ``multiclock on``), so in each step either clock, both or neither rises: every
  interleaving and ratio of the two domains, simultaneous edges included. The synchronizers
  are ideal flop chains; a sample taken while a Gray pointer changes one bit gives the old
  or the new pointer, which the one-bit step property makes safe. Both resets are asserted
  in the first step only. Proved: each Gray pointer is the code of its binary pointer and
  changes at most one bit per clock of its domain; the occupancy (write minus read binary
  pointer) stays within ``DEPTH``; a push is accepted only below ``DEPTH`` entries and a pop
  only above zero; each side's level against the synchronized far pointer stays within
  ``DEPTH``; full and empty are the compares with the far pointer seen at the last clock of
  their domain, so when each was computed from the far side's current pointer they mean
  exactly ``DEPTH`` and zero entries and are never set at once. With a far pointer still in
  flight the flags are only pessimistic, and both can be set together (a FIFO filled by a
  fast writer before the reader has seen the first word); that is intended. The RAM-backed
  storage (``USE_RAM = 1``) shares the pointer and flag logic and is not in the proof.
* ``idn_buf_alloc`` and ``idn_sched_rtq``: see the buffer manager and die scheduler
  chapters (Formal proof).

Measured with ``make formal`` (two proofs at a time, on a shared 8-core machine under a
load of about 10): 21 proofs, 109 s wall clock, 213 CPU-seconds in all (an earlier run of
the same proofs: 129 s, 226 CPU-seconds; the frames and times of a PDR run move with small
changes of the netlist and with the load). Per proof, engine, depth (PDR: highest frame
reached; k-induction: induction length) and CPU-seconds:

==========================================  ==================  ==================  =====
Proof (task)                                Engine              Depth               CPU s
==========================================  ==================  ==================  =====
``idn_buf_alloc`` s4, s5, s4_slots          PDR                 frames 40, 94, 28   8, 35, 89
``idn_credit_cnt`` max5_ret1, max5_ret2     k-induction         k = 2 (base 20)     0, 0
``idn_fifo`` d4, d3, d3_ft, d5_ram          PDR                 frames 13 to 16     1 in all
``idn_fifo_async`` d4_s2, d2_s2, d4_s3      PDR                 frames 40, 38, 54   2, 0, 10
``idn_fifo_async_cover`` d4_s2              cover (smtbmc)      depth 24            0
``idn_onehot_to_bin`` n1, n5, n8, n16       k-induction         k = 1               0
``idn_rr_arb`` n4                           PDR                 frame 7             0
``idn_sched_rtq`` t2_d2                     PDR                 frame 32            50
``idn_wrr_arb`` n4_w2, n3_w3                PDR                 frames 15, 18       4, 5
==========================================  ==================  ==================  =====

The cover run (``idn_fifo_async_cover.sby``) reaches full and empty set at once and full
with no entry left, the pessimistic states the flags allow. Left out of ``make formal`` for
time and run once: ``idn_fifo_async`` depth 8 with three stages (passes, about 40
CPU-seconds).

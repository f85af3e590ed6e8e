Top-level test plan
===================

The top-level environment checks ``idn_top`` end to end against a transaction-level
reference model written from this specification. Testbench top ``tb_idn_top``
(``dv/top``), environment package ``idn_env_pkg`` (``dv/env``, one class per file), tests in
``dv/top/tests`` (one class per file), file list ``dv/top/tb_idn_top.f``. Tests are selected
by ``+test=<class>`` and named by ``+name=<name>``; ``+seed=<n>`` fixes the random sequence,
``+watchdog=<n>`` overrides the cycle limit, ``+stall_limit=<n>`` the longest time
without a completion while commands are outstanding (300,000 core cycles), ``+verbose``
prints every submission and ``+trace_top`` every handshake on the unit boundaries inside
the top.

Environment
-----------

* Clocks: ``clk_host`` 2.0 ns, ``clk_core`` 2.5 ns, started with a phase offset; both resets
  are driven by the environment (also in the middle of traffic).
* AXI memory model (host clock): sparse byte memory; random read and write-response latency
  or a fixed latency (125 host cycles, 100 core cycles); random ready and valid
  back-pressure on all five channels; responses out of order across IDs and read beats of
  different IDs interleaved; SLVERR or DECERR injected by address range, for all or a
  limited number of transactions. Handshakes are sampled by the interface at the rising
  edge and acted on at the falling edge.
* AXI protocol checker (concurrent assertions): valid held and payload stable until ready
  on every channel, INCR bursts of the full bus width, bus-aligned addresses, no burst
  across 4 KiB, unique IDs among outstanding transactions, at most 32 reads and 16 writes
  outstanding, WLAST exactly on the last beat.
* APB agent, APB protocol checker (setup before access, stable transfer, bounded wait) and a
  register layer with every address, reset value and field of the register chapter; its
  mirror gives the NAND-side settings to the PHY and die models.
* Firmware model: four submission and four completion rings, descriptors packed byte by
  byte from the descriptor table (cross-checked against ``idn_desc_t``), scatter lists of
  one to eight segments that often cross 4 KiB, batched tail doorbells, reaping by phase
  bit on the completion interrupt (coalescing count and timeout, W1C) or by polling, head
  doorbells, abort by tag, error interrupt handling.
* NAND side: one PHY model and ``DIES_PER_CH`` die models per channel (``dv/nand``); the
  PHY model checks the PHY interface rules and every timing register. Injection of bit
  errors per sector area (anywhere, in the parity, in the last lane block, cleared at a
  read-retry level) and of program and erase status failures per plane.
* Reference model: predicts every completion (status, failed and erased masks, corrected
  bits, retries, small results) and the read buffer (programmed data, all ones when
  erased, failed sectors untouched); after each program it checks the die: each sector
  area at column ``i * A(t)``, descrambled with the seed of the dense sector index, holds
  data, address tag and CRC-32, and its BCH parity equals that of the reference encoder of
  ``dv/ref`` (compiled in by the file list, define ``IDN_ENV_HAVE_REF``; without it each
  test prints a notice that the parity was not checked).
* Scoreboard: reads only from submission rings and program buffers; writes only into read
  buffers of running commands and into completion rings at the tail with the right phase;
  a completion's AW only after the write responses of all its data, and no data write
  after it; the completion interrupt never rises more often than flagged completions were
  answered; every reaped completion and every byte of the read buffer.
* Reference decode of sectors above t: for every sector read with more than t active bit
  errors the reference model rebuilds the received area (reference encoding of the sector's
  data and address tag with the injected errors of the read level) and decodes it with the
  reference decoder of ``dv/ref``. It predicts the codec's verdict honestly: locator degree
  above t, root count, or a miscorrection to another codeword that the CRC or the address
  tag catches (all uncorrectable at the completion); a miscorrection that passed both
  checks would be predicted as delivered with the decoder's data (never seen).
* Unit probe (``idn_unit_probe``, fed by ``tb_idn_top`` from handshakes of the interface
  chapter): commands accepted by the scheduler, operations offered to and taken by each
  channel (kind, die, tags, cache flag), channel events, decode jobs and sector results,
  and the buffer's free-slot count (``env_if.buf_free``; no register shows it). The
  scoreboard checks every read's sector results: a sector above t never has a clean or
  corrected first result (nor any result when it ends uncorrectable), and its first result
  equals the reference decoder's verdict.
* NAND model hooks: each die keeps a command log (opcode, core cycle, busy) and a feature
  log (every set features that took effect), read by the tests for cache chains, suspend
  and resume commands, status polling times and the read-retry levels.
* Coverage: operation kinds, t, errors per sector (0, 1, t/2, t, t+1), planes, rings,
  status codes, retry depth, abort points, AXI responses per direction, completion ring
  wraps, and scenario events sampled by the tests (merged reads and programs, cache read and
  program chains, a failure inside a cache program chain, program and erase suspend, the
  suspend limit, timeout and suspend in one cycle or suspend first, channel reset, a
  miscorrection caught, SLVERR in a retry, interrupt by count and by timeout, tag reuse,
  every die busy). The buffer quota cover point is not visible at the top and stays with
  the buffer bench.

Same-block order is checked through the data (a read after a program returns the
programmed data; a program after an erase finds an erased page, which the die model
checks); completion order itself is not checked, since reads of one block may complete in
either order.

Tests
-----

==========================  ===============================================================
Test                        What it checks
==========================  ===============================================================
top_smoke_{dc,boot}         one-plane and two-plane program and read end to end, t/2 bit
                            errors in every sector (t = 40 datacenter, 8 boot)
top_regs_{dc,boot}          reset values, RW readback, byte strobes, PSLVERR, descriptor
                            packing against the shared struct
top_ecc_t{4,17,40,72}_dc,   0, 1, t/2, t, t+1 errors per sector, errors in the parity and in
top_ecc_t{4,8}_boot         the last lane block; t+1 reported uncorrectable and not written
top_prog_fail_*,            program and erase status failure with the plane mask, no retry
top_erase_fail_*
top_axi_*                   SLVERR and DECERR on a read's data write and on a program's data
                            read: AXI_ERR, no write after the completion, block usable after
top_small_*                 read ID, read status, set and get features, reset
top_invalid_*               every invalid-descriptor rule (no NAND command issued) and a
                            busy tag (consumed, TAG_BUSY error interrupt)
top_abort_*                 abort of a queued command
top_erased_*                erased pages with bit errors below the threshold, mixed planes
top_retry_*                 read retry cleared at a table entry, and exhausted
top_raw_*                   raw program and raw read
top_random_s{1,2}_*         random mixed traffic on all dies and rings with back-pressure
top_reset_traffic_*         reset with commands in flight, then normal operation
top_acc_read_dc             acceptance 1: read throughput in bytes per core cycle
top_acc_dq_dc               acceptance 2: DQ-busy fraction per channel over 20,000 cycles
top_acc_codec_dc            acceptance 3: codec latency at t = 72 (72 errors and clean),
                            measured at the codec's decode-job and sector-result boundary
                            minus the lane streaming time
top_acc_prog_dc             acceptance 4: program throughput in bytes read from AXI per cycle,
                            six sequential two-plane pages per die, program quota at its
                            largest value: whole run (first doorbell to last completion) and
                            steady window (last completion of page 0 to the last AXI read)
top_tplus1_t{4,17,40,72}    t and t+1 errors anywhere, in the parity, in the last partial lane
_dc, top_tplus1_t{4,8}      beat (rest in the parity), in parity and last lane block, on both
_boot                       planes of two dies read at once; at t = 4 also t+1 patterns that
                            the BCH decoder miscorrects (found with the reference decoder): a
                            t+1 sector completes uncorrectable and unwritten, its codec result
                            is never clean or corrected and equals the reference verdict (CRC
                            or address tag for a miscorrection)
top_tswitch_{dc,boot}       pages at four t values on one die and on dies of every channel,
                            all with errors; whole-page and single-sector reads in batches so
                            that t changes from one command (and sector) to the next in the
                            codec
top_timeout_{dc,boot}       read and program die timeouts: TIMEOUT, CH_RESET interrupt,
                            ERR_LOG0/1, a queued read of the other die issued again, a program
                            in flight OK or RESET_ABORT; no slot leak (free count)
top_timeout_susp_{dc,boot}  a read that suspends a hung program with the program's timeout
                            swept cycle by cycle around the suspend decision: program TIMEOUT,
                            read delivered, no suspend command after a same-cycle timeout
                            (the timeout wins), no slot leak, die usable after
top_retry_tab_{dc,boot}     retry success at attempt k = 1..4 with the table walk wrapping,
                            exhaustion, two dies retrying at once; feature log holds the
                            walked levels then RETRY_DEFAULT before the completion
top_retry_slverr_{dc,boot}  SLVERR on the host write of a retry attempt's data: AXI_ERR, level
                            restored (feature log), slots freed, die serves the next command
top_abort_mid_{dc,boot}     abort while the page streams out, while the codec holds the
                            sectors, while the DMA writes: one ABORTED completion, no write
                            after it, slots freed, the page reads back after
top_suspend_{dc,boot}       read priority over queued programs; program and erase suspend
                            with the opcodes, the minimum run time and the suspend limit
top_multi_{dc,boot}         every die programming at once, two-plane merge of programs and
                            reads, no merge across blocks or ahead of a same-block program,
                            cache program and cache read chains (command log), a status
                            failure inside a cache program chain, same-block order of
                            program, read, erase
top_host_{dc,boot}          scatter lists of 1..8 odd-length segments across 4 KiB, sector
                            mask subsets, scrambler seed per page, AXI_MAX_RD reads and
                            AXI_MAX_WR writes outstanding at once
top_fe_{dc,boot}            prefetch burst size, tag reuse, dispatch order of pre-filled rings
                            against the weights, busy tag with mask, status, logs and clear,
                            completion interrupt by count and by timeout, small rings that
                            wrap
top_timing_{dc,boot}        every timing register at two non-reset sets checked by the PHY
                            model; first status poll and poll interval from the command log
top_codec_tput_dc           codec throughput inside the top at t = 40 with 20 errors, all
                            channels busy: bits per cycle per lane (target 64)
==========================  ===============================================================

Tests that fail today are listed in ``dv/known_issues.txt`` with their reason or measured
figure.

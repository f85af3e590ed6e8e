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
* Cover report: ``make test`` builds both top benches with Verilator's ``--coverage-user``
  (and the RTL's line coverage, test plan); each top-level test writes its covergroup
  samples to ``logs/<name>.cov.dat`` in the runner's build folder, and
  ``dv/scripts/cov_summary.sh`` (called by the runner at the end of every run that has
  top-level tests) merges them per configuration into ``cov_top_boot.dat`` and
  ``cov_top_datacenter.dat`` and prints, per cover point, the bins hit out of those
  defined, then every bin not hit with its reason from ``dv/coverage_exclusions.txt``
  (outside the configuration's range, or the test to add). A top-level test that ran
  without its data file fails the run; under ``make coverage`` a bin not hit without a
  reason fails too. The datacenter configuration's scenario bins (merges, cache chains,
  suspend, timeouts, interrupts, ring wraps) are hit by datacenter variants that are in
  ``make test-long`` only, so in ``make test`` their reason is the variant to add.
* ``top_regs_ctl_*``: the control registers and ring error paths that no other top-level
  test writes: PROG_QUOTA in range, at the maximum and refused (QUOTA_ERR, write 1 to
  clear), ADDR_FMT and SQ_WEIGHT readback, PSLVERR past a ring's last register, DQ_BUSY
  counting a read and cleared by a write to its first word (a write to another word is
  refused), a DECERR on a submission ring fetch (ring stopped in SQ_CTRL and STATUS,
  SQ_FETCH_ERR, ERR_LOG0/1; restarted by writing SQ_CTRL 0, then the command completes), a
  SLVERR on a completion write (CQ_CTRL, CQ_WRITE_ERR, ERR_LOG1; restarted by CQ_CTRL), and
  a read with read-retry enabled that needs no attempt.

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
top_raw_*                   raw program and raw read of a two-plane page at T_MAX: as many
                            sectors per plane as eight 4 KiB segments hold (all in boot, 13
                            of 16 per plane in the datacenter configuration)
top_random_s{1,2}_*         random mixed traffic on all dies and rings with back-pressure
top_random_f{1..4}_*        random traffic with status failures, die timeouts and aborts
top_random_m{1,2}_*         the same with die timeouts open on several channels at once and
                            aborts of commands that carry a fault (retry read, status
                            failure, timed-out read)
top_sq_restart_{dc,boot}    SLVERR and DECERR on descriptor fetches of every ring (once,
                            twice in a row, before the wrap): ring stopped at the failed
                            burst's head, logged index, firmware restart, every descriptor
                            dispatched exactly once and in ring order
top_reset_traffic_*         reset with commands in flight, then normal operation
top_poll_lat_{dc,boot}      mixed program, read-back and erase streams on every die at
                            t = T_MAX: for every program or erase busy period that ends
                            during another die's data output, R/B# high (or the first check)
                            to the status poll below one sector's output time plus POLL_INT
                            plus the four-cycle R/B# synchronizer latency, for every poll,
                            the sector's output time measured on the bus (first to last
                            data-out beat of the sector in progress when the sequencer sees
                            R/B# high); the count above the bound with a full-rate sector
                            is also reported; data checked by the scoreboard
top_acc_read_dc             acceptance 1: read throughput in bytes per core cycle
top_acc_read_lat400_dc      acceptance 1 at 400 core cycles of AXI latency (same target)
top_acc_dq_dc               acceptance 2: DQ-busy fraction per channel over 20,000 cycles
top_acc_codec_dc            acceptance 3: codec latency at t = 72 (72 errors and clean),
                            measured at the codec's decode-job and sector-result boundary
                            minus the lane streaming time
top_acc_prog_dc             acceptance 4: program throughput in bytes read from AXI per cycle,
                            twelve sequential two-plane pages per die, program quota at its
                            largest value: whole run (first doorbell to the last program data
                            beat read from AXI) and steady window (last completion of page 0
                            to the same beat)
top_acc_prog_lat400_dc      acceptance 4 at 400 core cycles of AXI latency (same target)
top_tplus1_t{4,17,40,72}    t and t+1 errors anywhere, in the parity, in the last partial lane
_dc, top_tplus1_t{4,8}      beat (rest in the parity), in parity and last lane block, on both
_boot                       planes of two dies read at once; at t = 4 also t+1 patterns that
                            the BCH decoder miscorrects (found with the reference decoder),
                            above t = 4 a fixed-seed t+1 search and, where it finds none,
                            codeword patterns the decoder miscorrects by t bits: a t+1
                            sector completes uncorrectable and unwritten, its codec result
                            is never clean or corrected and equals the reference verdict (CRC
                            or address tag for a miscorrection)
top_tswitch_{dc,boot}       pages at four t values on one die and on dies of every channel,
                            all with errors; whole-page and single-sector reads in batches so
                            that t changes from one command (and sector) to the next in the
                            codec; two t in flight at once in the solvers and Chien engines
                            (unit probe), every back-half sector from its slot's decode job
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
top_retry_many_{dc,boot}    three reads of one die failing at once while other dies retry: data,
                            feature logs, failed result to retry set features and clearing
                            result to restore per die (bound)
top_retry_faddr_boot        retry feature address disabled mid-sequence and enabled again: the
                            recovery rules' completion, default level before it, tag reuse
top_prog_reset_{dc,boot}    die timeout during another die's two-plane program data input:
                            RESET_ABORT when interrupted, no slot leak, dies usable after
top_plane_tmo_{dc,boot}     a die busy after the first plane's confirm (32h, 11h) of a two-plane
                            read and program: TIMEOUT within the limit, channel reset, the
                            other die's reads delivered
top_read_hot_{dc,boot}      programs of a die with five reads in flight: each completes within
                            20,000 cycles
top_susp_wb_{dc,boot}       program suspend only T_WB plus the R/B# synchronizer latency after
                            the confirm and with R/B# low (PHY model check)
top_rsv_hot_{dc,boot}       a two-plane program among one-plane reads that keep the buffer
                            full: reserved after at most 16 reads, completed after at most 60,
                            reads of every die go on (also with a one-plane program)
top_erase_hot_{dc,boot}     an erase of a die whose programs keep coming, without and with
                            cache programs: 60h after at most 16 program starts, within bounds
top_susp_rb_{dc,boot}       no suspend to a die whose R/B# has risen while another die's data
                            output held the bus (program and erase, rounds of offsets)
top_susp_poll_{dc,boot}     R/B#-to-poll time of a die whose suspend waits for the bus: after an
                            R/B# rise during another die's data output (program and erase
                            suspend) polled below the measured sector plus POLL_INT plus 4;
                            behind a program's data input no later than without suspend
top_abort_hole_{dc,boot}    a two-plane read with sector holes aborted in its tR while decode
                            jobs queue up: ABORTED, one decode job and result per sector
top_abort_cut_{dc,boot}     a program aborted in its data input, then an erase aborted at its
                            D0h, each cut by another die's timeout reset after its confirm:
                            RESET_ABORT, never ABORTED
top_read_tmo_data_boot      die timeout while other reads are in data output and in the codec:
                            re-issued reads deliver their data, TIMEOUT, no slot leak
top_tag_reuse_{dc,boot}     a tag reposted in the first cycle its completion is visible (zero AXI
                            latency, polling every cycle): after a retry whose done request has
                            no restore (same die), after an abort of the idle tag, after an
                            abort of a queued read; data checked, no slot leak
top_regs_ctl_{dc,boot}      control registers no other test writes (PROG_QUOTA refused,
                            ADDR_FMT, SQ_WEIGHT, DQ_BUSY clear), ring stop and restart after a
                            fetch DECERR and a completion write SLVERR, read-retry unneeded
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
                            AXI_MAX_WR writes outstanding at once (one-sector commands
                            whose buffers cut each sector into 8 or 16 bursts; datacenter:
                            also whole-page buffers at 800 cycles of AXI latency)
top_fe_{dc,boot}            prefetch burst size, tag reuse, dispatch order of pre-filled rings
                            against the weights, busy tag with mask, status, logs and clear,
                            completion interrupt by count and by timeout, small rings that
                            wrap
top_timing_{dc,boot}        every timing register at two non-reset sets checked by the PHY
                            model; first status poll and poll interval from the command log
top_wrr_spread_dc           weighted round-robin with single-sector reads spread over all dies
                            in batches that no die queue limits: window shares per batch
top_regulator_{dc,boot}     per-ring bandwidth regulators: an unlimited ring, a read-limited
                            ring, a program-limited ring and a ring under its limit, the same
                            traffic with regulators off and on; bytes per ring over a window
top_codec_tput_dc           codec throughput inside the top at t = 40 with 20 errors, all
                            channels reading: per lane, decode bits streamed per cycle while
                            the lane has a job (queued or streaming, from its first unit),
                            the worst lane against 64; the delivered rate (all decoded bits
                            over first job to last result) printed, not checked
==========================  ===============================================================

Every top-level test, as named in ``dv/tests.txt`` (``make test``) and ``dv/tests_long.txt``
(``make test-long``), with its configuration. ``_boot`` runs the boot top, ``_dc`` the
datacenter top; a family's forms run the same test class.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test: configuration, target
     - Features and corner cases exercised

   * - | ``top_smoke_boot``: boot, make test
       | ``top_smoke_dc``: datacenter, make test
     - One-plane and two-plane program and read end to end with t/2 bit errors in every sector
       (t = 40 datacenter, 8 boot): completion status and masks, corrected-bit counts, every
       host byte, the flash contents (data, address tag, CRC, BCH parity).

   * - | ``top_regs_boot``: boot, make test
       | ``top_regs_dc``: datacenter, make test-long
     - Register layer after the firmware's ring setup: every register the layer knows at its
       reset or programmed value, RW write and readback, byte strobes (PSTRB), PSLVERR on a
       write to a read-only register and on unmapped addresses, STATUS idle, descriptor byte
       packing against the shared struct.

   * - | ``top_regs_reset_boot``: boot, make test
       | ``top_regs_reset_dc``: datacenter, make test-long
     - Reset values before any register write: every register of the register chapter
       (identity, configuration, control, status, interrupt, error log, abort, command and
       DQ-busy counters, the four submission and completion rings, the bandwidth regulator
       registers of the four rings and NODATA_CHARGE), the whole opcode table with
       SUSPEND, RESUME and RETRY_FADDR zero and disabled, every NAND timing, every timeout, the
       read-retry table and its default; no PSLVERR. Expected values are the chapter's, written
       out in the test; for SUSP_CTRL and STATUS, whose table entries contradict their own
       fields, the fields are taken.

   * - | ``top_ecc_t4_boot``: boot, make test
       | ``top_ecc_t8_boot``: boot, make test
       | ``top_ecc_t17_dc``: datacenter, make test-long
       | ``top_ecc_t40_dc``: datacenter, make test-long
       | ``top_ecc_t4_dc``: datacenter, make test-long
       | ``top_ecc_t72_dc``: datacenter, make test
     - Reads at strength t with 0, 1, t/2, t and t+1 errors per sector, errors in the parity
       bytes and in the last lane block; t+1 sectors reported uncorrectable in the result mask
       and not written to host memory; a second read of the correctable sectors completes OK.

   * - | ``top_tplus1_t4_boot``: boot, make test
       | ``top_tplus1_t8_boot``: boot, make test
       | ``top_tplus1_t17_dc``: datacenter, make test-long
       | ``top_tplus1_t40_dc``: datacenter, make test-long
       | ``top_tplus1_t4_dc``: datacenter, make test-long
       | ``top_tplus1_t72_dc``: datacenter, make test-long
     - t and t+1 errors anywhere, in the parity, in the last partial lane beat, half in parity
       and half in the last lane block, on both planes of two dies read at once; at t = 4 also
       t+1 patterns that the BCH decoder miscorrects (found with the reference decoder). A t+1
       sector completes uncorrectable and unwritten, its codec result is never clean or
       corrected and equals the reference decoder's verdict. Above t = 4 a fixed-seed search
       (+mis_tries, 4,000 patterns by default) tries random t+1 patterns with the reference
       decoder (syndromes of the pattern, Berlekamp-Massey, a splitting test of the locator,
       Chien search over the stored positions) and reports the patterns tried and found; such
       a pattern is miscorrected with a probability of about (n'/2^m)^t / t!, so the search
       finds none at t = 8 and above, and each such sector takes a codeword pattern instead:
       the BCH codeword of a one-bit message (CRC field zero) less t of its parity bits, which
       the decoder corrects by t bits into a codeword whose CRC does not match its data. The
       CRC must catch every one (codec result UNC_CRC, command UNCORR).

   * - | ``top_tswitch_boot``: boot, make test
       | ``top_tswitch_dc``: datacenter, make test-long
     - Pages at four t values on one die and on dies of every channel, all with errors;
       whole-page and single-sector reads in batches so that t changes from one command, and
       one sector, to the next in the codec while earlier sectors are in the solvers. The unit
       probe records t and slot of every decode job and every sector each key equation solver
       and Chien engine takes and releases: at least one cycle with two different t in flight
       among the solvers and among the Chien engines where there are two or more of them
       (datacenter), and among solvers and Chien engines together (both); every back-half
       sector carries the tag, sector and t of its slot's decode job, every take is released.

   * - | ``top_prog_fail_boot``: boot, make test
       | ``top_prog_fail_dc``: datacenter, make test-long
     - Program status failure: a two-plane program failing on plane 1 completes PROG_FAIL with
       plane mask 10b and plane 0 reads back; a one-plane failure gives 01b; no retry of a
       failed program.

   * - | ``top_erase_fail_boot``: boot, make test
       | ``top_erase_fail_dc``: datacenter, make test-long
     - Erase status failure: a two-plane erase failing on plane 0 completes ERASE_FAIL with
       01b; a repeated erase passes and the page reads as erased.

   * - | ``top_cache_fail_boot``: boot, make test
       | ``top_cache_fail_dc``: datacenter, make test-long
     - A program status failure inside a cache program chain: seven two-plane programs to seven
       blocks of one die, queued behind an erase, run as one chain (die command log: two 80h
       per program, 15h for every operation with cache, 10h at the chain's end; chain order
       from the unit probe); plane 1 of the third page fails (die model, one page address).
       That command alone completes PROG_FAIL with plane mask 10b (its result comes from FAILC
       of the next page's status), the other six complete OK and read back, plane 0 of the
       failing page too; no hang, every buffer slot free at the end (free-count probe).
       Programs select one sector per plane in boot (the reset program quota is one two-plane
       page) and whole pages in the datacenter configuration.

   * - | ``top_axi_rd_slverr_boot``: boot, make test
       | ``top_axi_wr_decerr_boot``: boot, make test
       | ``top_axi_rd_decerr_dc``: datacenter, make test-long
       | ``top_axi_wr_slverr_dc``: datacenter, make test-long
     - SLVERR and DECERR on a read's data write and on a program's data read: AXI_ERR, no data
       write after the completion, the block usable afterwards (the same page read again,
       another program).

   * - | ``top_small_boot``: boot, make test
       | ``top_small_dc``: datacenter, make test-long
     - Read ID at two addresses, read status of an idle die, set then get features (round trip,
       also on the die), reset, on the first and the last die.

   * - | ``top_invalid_boot``: boot, make test
       | ``top_invalid_dc``: datacenter, make test-long
     - Every invalid-descriptor rule (opcode, die, reserved bits, plane mask, t, sector mask,
       page bits, scatter list length) completes INVALID with no NAND command issued; a busy
       tag is consumed and raises TAG_BUSY on the error interrupt.

   * - | ``top_abort_boot``: boot, make test
       | ``top_abort_dc``: datacenter, make test
     - Abort by tag of a read queued behind a long erase: ABORTED, nothing written to its
       buffer; the other reads and the erase complete normally.

   * - | ``top_abort_mid_boot``: boot, make test
       | ``top_abort_mid_dc``: datacenter, make test-long
     - Abort by tag while the page streams out of the die, while the codec holds the sectors
       and while the DMA writes: one ABORTED completion, no host write after it, every buffer
       slot free again, the page reads back afterwards.

   * - | ``top_xor_abort_sched_boot``, ``top_xor_abort_aside_boot``: boot, make test
       | ``top_xor_abort_ro_wait_boot``, ``top_xor_abort_ro_data_boot``: boot, make test
       | ``top_xor_abort_last_boot``: boot, make test
       | ``top_xor_abort_sched_dc``, ``top_xor_abort_aside_dc``: datacenter, make test-long
       | ``top_xor_abort_ro_wait_dc``, ``top_xor_abort_ro_data_dc``: datacenter, make test-long
       | ``top_xor_abort_last_dc``: datacenter, make test-long
     - Aborts of XOR commands under the rule of the XOR test plan (Top level, Aborts and
       poisons), ``+test=xor_abort_rule``: a parity program aborted in the scheduler's queue
       and in its aside slot, a read-out aborted in its aside slot and during its data
       (``ABORTED``, context as it was, the commands behind them complete, read-outs exact);
       an accumulating program aborted after its last word (``ABORTED``, context poisoned,
       waiters after it ``XOR_POISONED``).

   * - | ``top_xor_clear_race_boot``: boot, make test
       | ``top_xor_clear_race_dc``: datacenter, make test-long
     - A poison in the cycle of a clear: an accumulating read ending ``AXI_ERR`` or
       ``ABORTED`` after its final sector, the next stripe with clear posted right after (32
       rounds of gap, cause and waiter): the waiter ``XOR_POISONED``, the later stripe never
       poisoned.

   * - | ``top_xor_tmo_boot``: boot, make test
       | ``top_xor_tmo_dc``: datacenter, make test-long
     - A die timeout of an accumulating read (``TIMEOUT``, poisoned, the read-out behind it
       ``XOR_POISONED``) and an accumulating read cut by the channel reset and issued again
       (``OK``, accumulated once).

   * - | ``top_xor_reset_boot``: boot, make test
       | ``top_xor_reset_dc``: datacenter, make test-long
     - Reset under XOR traffic at a random moment and during a sweep: contexts poisoned with
       count zero, read-outs ``XOR_POISONED``, then exact stripes on every context.

   * - | ``top_xor_busy_boot``: boot, make test
       | ``top_xor_busy_dc``: datacenter, make test-long
     - ``XOR_CTX.busy`` sampled back to back: high only during a clear, read-out or parity
       fill of that context, each sweep seen, the clear at most ``CW / 2 + 16`` cycles.

   * - | ``top_erased_boot``: boot, make test
       | ``top_erased_dc``: datacenter, make test-long
     - Erased pages with bit errors at or below ERASED_THRESH read as erased (all ones, erased
       mask); a page programmed on plane 0 only, read on both planes.

   * - | ``top_retry_boot``: boot, make test
       | ``top_retry_dc``: datacenter, make test-long
     - Read retry with the feature address enabled: a t+1 sector cleared at table entry first+1
       completes OK with two attempts; with one attempt allowed it completes UNCORR, unwritten;
       the die is back at the default level after each sequence.

   * - | ``top_retry_tab_boot``: boot, make test
       | ``top_retry_tab_dc``: datacenter, make test-long
     - Retry success at attempt 1..4 with the table walk wrapping from entry 15 to 0,
       exhaustion (UNCORR, failed mask, attempts), two dies retrying at once; the die's feature
       log holds the walked levels then RETRY_DEFAULT before the completion.

   * - | ``top_retry_slverr_boot``: boot, make test
       | ``top_retry_slverr_dc``: datacenter, make test-long
     - SLVERR on the host write of a retry attempt's data: AXI_ERR, the level restored (feature
       log), slots freed, the die serves the next command.

   * - | ``top_retry_many_boot``: boot, make test
       | ``top_retry_many_dc``: datacenter, make test-long
     - Three reads of one die (three blocks, queued behind an erase) failing at once, t+1
       sectors cleared at the second attempt's entry, while reads of three other dies need a
       retry: model status and data, each die's feature log (levels in order, default before
       each completion), and per other die the cycles from its first failed result to its
       first retry set features and from its clearing result to its restore, against a bound
       derived in the test's header (a die's retries are not held behind another die's).

   * - | ``top_retry_faddr_boot``: boot, make test
     - The retry feature address disabled during the clearing attempt, during a failing
       attempt and before the first read's results, enabled again before the completion: the
       completion the recovery rules give (OK, UNCORR with one retry, UNCORR with none), the
       default written before the completion when a level was set, no level written after it,
       the reused tag's next read at the default level; no hang, no slot leak.

   * - | ``top_prog_reset_boot``: boot, make test
       | ``top_prog_reset_dc``: datacenter, make test-long
     - A read's die timeout whose expiry is calibrated into another die's two-plane program
       data input on the same channel: the read TIMEOUT, the program RESET_ABORT when the
       reset interrupted it (OK otherwise), CH_RESET, every buffer slot free after each round,
       then programs and reads on both dies.

   * - | ``top_plane_tmo_boot``: boot, make test
       | ``top_plane_tmo_dc``: datacenter, make test-long
     - A die that pulls R/B# low after the first plane's confirm of a two-plane operation and
       keeps it low until a reset (die model ``hang_plane``): a two-plane read (TMO read 6,000,
       ``00h addr 32h``), then likewise a two-plane program (TMO program 8,000, ``80h addr
       data 11h``), each with two reads of the other die of the channel posted after the
       confirm. Each completes TIMEOUT within its limit plus 10,000 cycles of the confirm (the
       phase fails at 30,000 cycles), CH_RESET with ERR_LOG0/1, FFh on the die, the other die's
       reads delivered with their data, every buffer slot free; both dies program and read
       afterwards (registers chapter, Timeouts).

   * - | ``top_read_hot_boot``: boot, make test
       | ``top_read_hot_dc``: datacenter, make test-long
     - Four pages of die 0 programmed; tR 400, tPROG 800; rings 1 to 3 keep five two-sector
       reads of the die in flight over the four blocks (each posted again when one
       completes); 2,000 cycles later ring 0 posts three two-sector programs to three other
       blocks of the die. Each program must complete within 20,000 cycles of its posting
       (die scheduler chapter, Dispatch, rule 5, and Liveness: at most ten reads of the die
       go before each operation that is no read; the reads completed meanwhile are printed);
       the check is made once all three have completed, or after 100,000 cycles; then the
       reads stop and every command is checked by the scoreboard and the reference model.

   * - | ``top_susp_wb_boot``: boot, make test
       | ``top_susp_wb_dc``: datacenter, make test-long
     - Program suspend with SUSPEND 61h and RESUME D1h, minimum run 100, T_WB 40, tPROG 15,000;
       every die's R/B# falls exactly T_WB cycles after a busy command (PHY model
       ``rb_fall_dly``) and the PHY model checks each suspend command (``chk_susp``): at least
       T_WB plus the synchronizer latency (3 cycles: input flop and two-flop synchronizer,
       sequencer chapter, CE# and timing rules) after the die's last busy command, with the
       die's R/B# pin low that latency earlier. Three rounds of a two-sector single-plane
       program with a read of the same die posted 50, 150 and 250 cycles after its 80h (during
       its data input): the read completes before the program, the program is suspended and
       resumed on the die (its command log has a 61h, the die counts a suspend and a resume),
       the read's data is checked and the program is read back.

   * - | ``top_abort_hole_boot``: boot, make test
       | ``top_abort_hole_dc``: datacenter, make test-long
     - Channel 0, t = T_MAX, tR 1,000: three one-plane page reads of die 0 with t errors per
       sector, host writes slowed (10 % ready) and a page read (t errors per sector) on the
       first die of every other channel, so that the codec's lanes are shared and decode jobs
       queue in the PHY adapter; die 1 gets a two-plane read with holes (sect_mask
       00020008h) and then a program; the read of die 1 is aborted 150 to 850 cycles after
       its 30h (eight rounds, 100 cycles apart, in its tR). Per round: ABORTED, one decode job
       and one sector result for each of its two sectors (sequencer chapter, Abort by tag),
       every other command completed with its data, every buffer slot free, no assertion
       (``a_dec_room``). In boot this stimulus does not fill the four-entry decode job queue
       (the codec takes channel 0's jobs at the data-out rate; listed in
       ``dv/known_issues.txt``); the queue's full case is ``chan_dec_room``'s (NAND test
       plan).

   * - | ``top_abort_cut_boot``: boot, make test
       | ``top_abort_cut_dc``: datacenter, make test-long
     - Channel 0, POLL_FIRST_P and POLL_FIRST_E 8,000, TMO read 6,000, T_RST 1,200, tR 800,
       tPROG 1,000, tBERS 4,000, AXI latency fixed at 20 host cycles. Program phase: die 1's
       read hangs after 30h; a four-sector program of die 0 posted 300 cycles later is
       aborted when its 80h is on the die, its data input runs to 10h and the array finishes,
       then die 1's timeout resets the channel before die 0's first status poll. Erase
       phase, the same with a one-plane erase of die 0: die 1's read hangs again, the erase
       posted 300 cycles after the read's 30h is aborted when its D0h is on the die, its array
       time ends, and die 1's timeout resets the channel before any status poll of die 0. The
       program and the erase each complete RESET_ABORT (the page or block in doubt; OK only
       if a status poll of die 0 came between the confirm, 10h or D0h, and the FFh), never
       ABORTED once the confirm reached the die (architecture chapter, Errors and recovery);
       a phase whose confirm did not reach the die before the FFh fails. In each phase the
       read completes TIMEOUT with CH_RESET on the error interrupt and ERR_LOG naming die 1
       and its tag, and every buffer slot is free after the reset; both dies program and
       read afterwards.

   * - | ``top_rsv_hot_boot``, ``top_rsv_hot_1pl_boot``: boot, make test
       | ``top_rsv_hot_dc``, ``top_rsv_hot_1pl_dc``: datacenter, make test-long
     - Die tR 400, tPROG 800, PROG_QUOTA at its reset value; four pages of each of four dies
       (boot: every die; datacenter: dies 0 and 1 of channels 0 and 1) programmed, then rings
       1 to 3 keep three one-plane full-page reads (t = 5) of each die in flight, each posted
       again when it completes (in boot the 16 slots hold four such reads, so the free count
       reaches a read's count as each chain frees and never a two-plane page's while reads
       ask); 3,000 cycles later ring 0 posts a two-plane full-page program to channel 0, die 1
       (die scheduler chapter, Liveness: reads do not keep a program from the port). From its
       posting at most 16 reads complete before its data fetch starts (the four holding slots
       and one grant per read tag in flight) and at most 60 before it completes (its die's
       turn, Dispatch rule 5, with the other dies' reads between), within 100,000 cycles
       (datacenter 200,000: two channels carry the 16 KiB reads, 4,096 cycles of data
       output each); at
       least eight reads, and at least one of every die (the read head is round-robin over
       the dies that ask, losers first), complete in the 20,000 cycles after it. ``_1pl`` posts a one-plane
       program instead (no larger than the reads) with the same checks. The derivation is
       in the test's header. The reads stop, the page reads back; every command is checked
       by the scoreboard and the reference model.

   * - | ``top_erase_hot_boot``: boot, make test
       | ``top_erase_hot_cache_boot``: boot, make test
       | ``top_erase_hot_dc``, ``top_erase_hot_cache_dc``: datacenter, make test-long
     - Channel 1, die 0; tPROG 800, tBERS 4,000; page 0 of blocks 720 and 721 programmed;
       ring 0 keeps three single-plane two-sector programs of the die in flight (program k
       to block 700 + k mod 4, page k / 4), each posted again when one completes; 3,000
       cycles later ring 2 posts an erase of block 720. The forms without ``_cache`` clear the
       enable of the CACHE_PROG opcode entry (no 15h may reach the die), the ``_cache`` forms
       keep it (at least one 15h must). The erase's 60h must reach the die (die model command log) within 25,000
       cycles of its posting and after at most 16 program starts (80h) to the die (the die's
       turn of Dispatch rule 5 applied to the programs before a ready erase, plus the
       operations already in the sequencer and those started while the erase is fetched),
       and the erase must complete within 37,000 cycles; at least three programs complete in
       the 10,000 cycles after it. Then page 0 of block 720 reads back erased and that of
       block 721 with its data; every programmed page is checked on the die.

   * - | ``top_susp_rb_boot``: boot, make test
       | ``top_susp_rb_erase_boot``, ``top_susp_rb_s2_boot``: boot, make test
       | ``top_susp_rb_dc``, ``top_susp_rb_erase_dc``: datacenter, make test-long
     - Suspend with SUSPEND 61h and RESUME D1h, SUSP_CTRL minimum run 100, T_WB 40; channel 0, tR
       100, tPROG 400, tBERS 400, POLL_FIRST_R 300, R/B# falling exactly T_WB after a busy
       command. Per round die 1 gets a two-plane full-page read and die 0 a one-sector program
       (``_erase``: an erase), and a one-plane read of die 0 is posted a swept delay after die 0's
       80h (60h) reaches the die, so that the read wants a suspend while die 1's data output,
       which no suspend is inserted into, holds the bus (``_s2``: other seed and delays). The
       erase is posted twice die 1's slot reservation time after the read (2 * (2 * SPP + 1)
       cycles: 66 datacenter, 18 boot), since an erase, which reserves no slots, posted in the
       same cycle can reach the bus first (it did in all 10 datacenter rounds and in 1 of 10 boot
       rounds); the read of die 0 follows the 60h by 180 to 315 cycles, across the window derived
       in the test (die 1's output from 301 cycles after the 60h, die 0's R/B# rise at 417). Every
       61h must find die 0's R/B# pin low, or risen at most 5 cycles before (the 4 cycles the
       sequencer allows R/B# after T_WB, sequencer chapter, CE# and timing rules, and the PHY
       adapter's output register); the PHY model checks it with its suspend check (its window
       widened to these 5 cycles) and the test reports each 61h against the recorded R/B# edges.
       At least one round must have die 0's R/B# rise during die 1's page data output after its
       read was accepted, with no 61h between, or the test fails (check not run). Every command
       completes OK with its data. Each round reports die 1's 30h and output start and, for the
       case, die 0's R/B# rise and its next bus event (not checked here; the R/B#-to-poll time
       of a die whose suspend waits is the check of ``top_susp_poll``).

   * - | ``top_susp_poll_boot``, ``top_susp_poll_erase_boot``: boot, make test
       | ``top_susp_poll_din_boot``: boot, make test
       | ``top_susp_poll_dc``, ``top_susp_poll_erase_dc``: datacenter, make test-long
       | ``top_susp_poll_din_dc``: datacenter, make test-long
     - R/B#-to-poll time of a die whose suspend waits for the bus (sequencer chapter, R/B#-to-poll
       time, and Events: a die whose synchronized R/B# is high has finished or is about to be
       polled). The suspend settings of ``top_susp_rb`` (SUSPEND 61h, RESUME D1h, minimum run 100,
       T_WB 40, R/B# falling exactly T_WB after a busy command), POLL_INT at its reset value;
       channel 0, tR 100, tPROG 400, tBERS 400; die 1's block 568 (both planes) and die 0's block
       565 programmed first. Ten rounds; in round k POLL_FIRST_R is 100 + 50 k, die 1 gets a
       two-plane full-page read (t = 8 boot, 5 datacenter) and die 0 a one-sector program posted
       with it (``_erase``: an erase, posted 700 cycles after the read: posted 2 * (2 * SPP + 1)
       cycles after it, as in ``top_susp_rb``, its suspend was taken and sent with R/B# low before
       die 1's output began in all 10 rounds of a boot run at that offset, not a listed test; at
       700 it comes during that output, inserted at a sector boundary, or just before it); when die
       0's 80h (60h) is on its bus a one-sector read of die 0 is posted, so that its suspend
       becomes due while die 1's output holds the bus. Every poll of die 0 after an R/B# rise
       during die 1's output (PHY model records) must come below the output time of the sector in
       progress when the die context sees R/B# high, as measured on the bus, plus POLL_INT plus 4
       (nominal 202 boot, 329 datacenter at t = 5); at least one round must reach the case (a
       SUSPEND of die 0 taken by the channel before the rise, no 61h between, the rise during die
       1's output), or the test fails. ``_din``: die 1 gets a two-plane full-page program instead
       and die 0's operation is posted an offset after it (2,060 + 10 k cycles in boot, 100 + 60 k
       in datacenter), each round once with CTRL.SUSP_EN clear and once set; polls are not inserted
       into a program's data input, so the check is that from die 1's 10h to die 0's first status
       command the pass with suspend is no later than the one without, in every round that reaches
       the case (the rise during die 1's data input). In boot die 0 gets an erase in this form: the
       program quota (at most one two-plane page there) holds no program of die 0 beside die 1's
       page, whose data input then began about 2,500 cycles after die 0's 10h, beyond tPROG (a boot
       run of the form with a program of die 0, not a listed test). Every 61h must find die 0's
       R/B# low or risen at most 5 cycles before (PHY model suspend check, as in ``top_susp_rb``);
       every command completes OK with its data. Measured with a sequencer that polls such a die
       like any other: ``top_susp_poll_boot`` 6 of 10 rounds reach the case, worst 165 cycles
       (bound 202), ``top_susp_poll_erase_boot`` 10 of 10, worst 182, ``top_susp_poll_dc`` 8 of 10,
       worst 303 (bound 329), ``top_susp_poll_erase_dc`` 10 of 10, worst 285;
       ``top_susp_poll_din_boot`` 3 rounds and ``top_susp_poll_din_dc`` 9 rounds compared, 15
       cycles with and without suspend. The ``_din`` forms also pass on a sequencer that keeps
       such a die unpolled until its suspend job gets the bus, since nothing else waits for the
       bus at the end of die 1's data input; ``chan_susp_poll``, phase 2, with a third die's start
       waiting beside it, tells the two apart.

   * - | ``top_tag_reuse_boot``: boot, make test
       | ``top_tag_reuse_dc``: datacenter, make test-long
     - The firmware reposts a tag as soon as it reaps the tag's completion, with the AXI
       memory at zero latency and no back-pressure and the completion rings polled every host
       cycle. Three reads of one die, each failing with one attempt while an erase keeps the
       die busy, the retry feature address disabled once the first result failed (no set
       features operation of the scheduler, a done request without restore; at least one
       round must show no RETRY_DEFAULT written before the completion), each tag reposted at
       once with a read of a clean page of the same die. An
       abort of an idle tag followed at once by a program and then a read on that tag; an
       abort of a read queued behind an erase, its tag reposted at once. Model status and
       data for every command, every buffer slot free after each part.

   * - | ``top_read_tmo_data_boot``: boot, make test
     - A read's die timeout calibrated to expire while reads of the other dies of the channel
       are in data output and in the codec: the timed-out read TIMEOUT, the interrupted reads
       re-issued after the channel reset and delivered with their data, none taken again after
       its data output, every buffer slot free after each round.

   * - | ``top_regs_ctl_boot``: boot, make test
       | ``top_regs_ctl_dc``: datacenter, make test-long
     - PROG_QUOTA at a value in range, at BUF - PLANES x SPP and above it (refused: the value
       stays, QUOTA_ERR set, cleared by writing 1); ADDR_FMT readback; SQ_WEIGHT written 0
       reads back in 1..255; PSLVERR past a ring's last register; DQ_BUSY non-zero after a
       read, cleared on every channel by a write to its first word, PSLVERR on a write to
       another word; a DECERR on a submission ring fetch: SQ_CTRL and STATUS stopped,
       SQ_FETCH_ERR, ERR_LOG0 ring and ERR_LOG1 code 2, the command waits and completes after
       SQ_CTRL is written 0; a SLVERR on a completion write: CQ_CTRL and STATUS stopped,
       CQ_WRITE_ERR, ERR_LOG1 code 3, the completion arrives after CQ_CTRL is written 0; a
       clean read with read-retry enabled completes OK.

   * - | ``top_raw_boot``: boot, make test
       | ``top_raw_dc``: datacenter, make test-long
     - Raw program and raw read of a two-plane page: the die holds the host bytes at column i
       A(t) with no scrambler, CRC or parity; injected bit errors come back uncorrected.

   * - | ``top_random_s1_boot``: boot, make test
       | ``top_random_s1_boot_x2``: boot, make test
       | ``top_random_s2_boot``: boot, make test
       | ``top_random_s2_boot_x2``: boot, make test
       | ``top_random_s3_boot``: boot, make test
       | ``top_random_s4_boot``: boot, make test
       | ``top_random_s5_boot``: boot, make test
       | ``top_random_s6_boot``: boot, make test
       | ``top_random_s1_dc``: datacenter, make test
       | ``top_random_s1_dc_x2``: datacenter, make test-long
       | ``top_random_s2_dc``: datacenter, make test-long
       | ``top_random_s2_dc_x2``: datacenter, make test-long
       | ``top_random_f1_boot`` .. ``top_random_f4_boot``: boot, make test
       | ``top_random_f1_dc``, ``top_random_f2_dc``: datacenter, make test-long
       | ``top_random_m1_boot``, ``top_random_m2_boot``: boot, make test
       | ``top_random_m1_dc``, ``top_random_m2_dc``: datacenter, make test-long
     - Random mixed traffic on a fixed seed over all dies and rings: one- and two-plane
       programs at random t, reads of random sector subsets with errors up to t and sometimes
       t+1, erased pages, erases, small commands, invalid descriptors; random AXI latency,
       out-of-order and interleaved responses, back-pressure on every channel (+bp), batched
       doorbells. The _x2 forms run the same seed from a second random initial state of the
       design. The _f forms add faults at a rate per mille (off by default): program and erase
       status failures (+sfail_pm; PROG_FAIL / ERASE_FAIL with the plane mask, the page not
       read, the block erased again), die timeouts of a read, program or erase (+tmo_pm;
       TIMEOUT, channel reset, reads of the channel complete normally, its programs and
       erases OK or RESET_ABORT) and aborts by tag at a random delay after submission
       (+abort_pm; ABORTED or the real status, no host write of an aborted read after its
       completion, the buffer of a read that was not aborted checked). Data of every command
       that completes OK is checked; at the end all buffer slots are free. A page or block
       whose program or erase may have been cut is not read until its completion shows OK.
       RESET_ABORT is accepted only for a program or erase that the scheduler had offered to
       the channel (unit probe); one still queued completes normally. The _m forms also give
       +tmo_multi (one die timeout open per channel, several channels at once; at least two
       open together) and +abort_fault (aborts of a read with t+1 errors that retry entry 3
       clears, read retry on; of a program or erase with a status failure; of a timed-out
       read: ABORTED or the fault's own status; an injection the aborted command never reached
       is withdrawn; at least one of each). The retry read and the timed-out read do not
       rest on the schedule: a run whose commands took no read that needs a retry posts one
       after its last command, on the first die, in die order, that has nothing outstanding,
       on a channel with no die timeout or channel reset open and no status failure
       outstanding: a program of page 0 of a block the random commands do not use (plane 0,
       t = T_MAX, OK required), t+1 errors in sector 0 that retry entry 3 clears, and a read
       of that sector with retry (three attempts from entry 2), aborted as soon as the die
       takes the retry's first set features (OK with its data checked, or ABORTED; a read
       that completes before its abort, or a retry that never starts, fails the test). A run
       whose commands left no aborted timed-out read then posts one: a one-sector read to a
       die chosen by the same rule; the die model hangs it and the abort follows 2,000
       cycles after the die took it, before the read timeout (TIMEOUT expected, ABORTED
       allowed). Each runs only in a run that would otherwise miss its kind and draws
       nothing before the last command, so the other seeds keep their trajectories.

   * - | ``top_reset_traffic_boot``: boot, make test
       | ``top_reset_traffic_dc``: datacenter, make test-long
     - Both resets asserted at a random moment with commands in flight on every die; afterwards
       the block is idle, reprogrammed from its reset values, every die gets a reset command,
       and new programs and reads complete and check.

   * - | ``top_timeout_boot``: boot, make test
       | ``top_timeout_dc``: datacenter, make test-long
     - Read and program die timeouts: TIMEOUT, CH_RESET error interrupt with ERR_LOG0 and
       ERR_LOG1, a queued read of the other die issued again after the channel reset, a program
       in flight OK or RESET_ABORT, both dies usable after; no slot leak.

   * - | ``top_timeout_susp_boot``: boot, make test
       | ``top_timeout_susp_dc``: datacenter, make test-long
     - A read that suspends a hung program with the program's timeout swept cycle by cycle
       around the suspend decision: program TIMEOUT (or RESET_ABORT), the read delivered, no
       suspend command after a same-cycle timeout (the timeout wins), no slot leak.

   * - | ``top_suspend_boot``: boot, make test
       | ``top_suspend_dc``: datacenter, make test-long
     - Read priority over queued programs; program and erase suspend with the opcodes
       programmed, the minimum run time and the suspend limit; the suspended program resumes
       (command log) and reads back.

   * - | ``top_multi_boot``: boot, make test
       | ``top_multi_dc``: datacenter, make test-long
     - Every die programming at once; two-plane merge of programs and of reads; no merge across
       blocks or ahead of a same-block program; cache program and cache read chains (command
       log); a status failure inside a chain of programs to four blocks; same-block order of
       program, read, erase, read, program, read.

   * - | ``top_host_boot``: boot, make test
       | ``top_host_dc``: datacenter, make test-long
     - Scatter lists of one to eight odd-length segments across 4 KiB, sector-mask subsets, the
       scrambler seed per page, AXI_MAX_RD reads and AXI_MAX_WR writes outstanding at once
       with buffers that cut each sector into many bursts; in the datacenter configuration
       also with whole-page buffers (one or two bursts per sector) at 800 core cycles of AXI
       latency, two-plane programs and reads on every die (the DMA holds one sector per AXI
       ID; the boot DMA holds eight per direction, fewer than its ID pools, and the test prints
       its maxima).

   * - | ``top_fe_boot``: boot, make test
       | ``top_fe_dc``: datacenter, make test-long
     - Prefetch burst size (PREFETCH descriptors and never more), dispatch order of pre-filled
       rings against the weights over one round, tag reuse at once after a completion, busy tag
       with its mask, status, logs and clear, completion interrupt by count and by timeout,
       small rings that wrap.

   * - | ``top_wrr_boot``: boot, make test
       | ``top_wrr_dc``: datacenter, make test-long
     - Weighted round-robin over a long window: weights 8, 4, 2, 1; every command an erase of
       die 0, so that all four rings' heads wait for the same die credit and every dispatch is
       an arbitration among all four; the firmware refills the ring with the fewest
       undispatched descriptors. Over 360 dispatches (after 30) every ring holds a fetched
       descriptor at every dispatch; dispatch shares within w_r of N w_r / 15 (turn
       granularity) and fetch shares within w_r + PREFETCH (prefetch depth and burst
       granularity), bounds derived in the test's header.

   * - | ``top_wrr_spread_dc``: datacenter, make test-long
     - Weighted round-robin with the rings' commands spread over all dies: weights 8, 4, 2, 1;
       eight batches of single-sector reads (62, 42, 32 and 27 per ring, dies in turn over all
       dies, at most DIE_Q_DEPTH per die, so no descriptor waits for a die credit), all four
       doorbells rung together. Window of a batch: dispatches 17 to 91 (5 periods of 15); every
       ring holds a fetched descriptor at every dispatch in it; dispatch shares within w_r of
       75 w_r / 15 per batch and within 8 w_r over the 600 window dispatches, bounds derived in
       the test's header.

   * - | ``top_sq_restart_boot``: boot, make test
       | ``top_sq_restart_dc``: datacenter, make test-long
     - Descriptor fetch errors and ring restart: SLVERR or DECERR on the fetch of three entries
       of every ring (one early, one failing twice in a row, one just before the wrap), traffic
       of programs and reads on dies of every channel in batches, 76 descriptors per ring (each
       wraps). The firmware restarts every stopped ring from its error interrupt (SQ_CTRL
       written 0). Each stop's head holds a planted error within PREFETCH entries, the error
       log names that head, every ring stops as often as its errors fire, every descriptor is
       dispatched exactly once between submission and completion and in ring order.

   * - | ``top_regulator_boot``: boot, make test
       | ``top_regulator_dc``: datacenter, make test-long
     - Per-ring bandwidth regulators (front-end chapter). Ring 0 reads unlimited, ring 1 reads
       limited on its read bucket, ring 2 programs limited on its program bucket, ring 3 reads
       posted at a fixed interval under a read limit of twice its offered rate; one-plane
       commands over all dies, programs to pages of their own, data checked by the
       scoreboard. The same traffic runs with the regulators off, then on; bytes of the
       commands the scheduler accepts are counted per ring over a window of 100,000 cycles
       (datacenter) or 40,000 cycles (boot: a shorter window of the slower configuration,
       rates a quarter byte per cycle instead of 2 bytes and ring 3 at 0.5 byte per cycle
       instead of 8). Checked with the regulators on: each limited ring at most rate x window
       + burst + one command (credit then debt: the level ends at most one charge below
       zero); the unlimited ring more than each limited ring; ring 3 within 2 % of its bytes
       with the regulators off; ring 1 slower than with the regulators off.

   * - | ``top_timing_boot``: boot, make test
       | ``top_timing_dc``: datacenter, make test-long
     - Every timing register at two non-reset sets, checked on the bus by the PHY model; first
       status poll and poll interval from the command log.

   * - | ``top_poll_lat_boot``: boot, make test
       | ``top_poll_lat_dc``: datacenter, make test-long
     - Mixed program, read and erase load on every die: R/B#-to-poll time of every busy
       period that ends during another die's data output, from the PHY models' poll
       records (requirement: below one sector's output time plus POLL_INT; checked for
       every poll against the output time of the sector in progress when the sequencer sees
       R/B# high, as measured on the bus, plus POLL_INT plus the four-cycle R/B#
       synchronizer latency, since a sector's output is slower than PHY_BEATS bytes per
       cycle when data-out waits for receive credits and a poll cannot go before its end).

   * - | ``top_acc_read_dc``: datacenter, make test-long
     - Acceptance 1: two-plane 16 KiB cache reads on all 32 dies, tR 4,000, 20 errors per
       sector at t = 40, 100-cycle AXI latency: bytes per core cycle (target 26).

   * - | ``top_acc_read_lat400_dc``: datacenter, make test-long
     - Acceptance 1 with a fixed AXI latency of 400 core cycles (1 us, a flash back end behind
       PCIe): same workload and target (26 bytes per core cycle in the steady window).

   * - | ``top_acc_dq_dc``: datacenter, make test-long
     - Acceptance 2: random 4 KiB reads at t = 40, one outstanding per die and posted again
       from its completion (the firmware reaps on the completion interrupt), die
       tR 4,000, fixed 100-cycle AXI latency, every ready high. The data is programmed
       first: on every die two pages of both planes, each plane with one four-sector region
       at a random first sector; each read takes one of its die's four regions at random
       (data checked by the scoreboard; the sectors decode clean). After a 30,000-cycle
       warm-up each channel's DQ_BUSY is read at the start and the end of a 20,000-cycle
       window: DQ-busy fraction of every channel (target 80%), DQ_BUSY against the PHY
       models' count of the same cycles (at most 20 cycles apart). Printed, not checked: an
       accounting of every window cycle per channel (data out, command and address beats;
       an idle cycle while a read start waits on the channel or a ready die's output runs
       or waits, by the kinds of the beats around it; with every die of the channel in tR;
       else by the stage of the completion path its waiting dies are in: decode, data
       write, completion write, firmware, descriptor fetch, scheduler, channel intake), and
       the mean round trip of a die's read split at the same points.

   * - | ``top_acc_codec_dc``: datacenter, make test-long
     - Acceptance 3: codec latency at t = 72, 72 errors and a clean sector, from the last
       codeword beat to the sector result (targets 400 and 24 cycles).

   * - | ``top_acc_prog_dc``: datacenter, make test-long
     - Acceptance 4: sequential two-plane programs, tPROG 12,000, twelve pages per die (a
       sustained run): bytes read from AXI per core cycle from the first doorbell to the last
       program data beat read from AXI (after it no data is taken, so the last tPROG is not
       part of the window), and in the steady window from the last completion of page 0 to
       that beat (target 24 for both).

   * - | ``top_acc_prog_lat400_dc``: datacenter, make test-long
     - Acceptance 4 with a fixed AXI latency of 400 core cycles: same workload, windows and
       target.

   * - | ``top_codec_tput_dc``: datacenter, make test-long
     - Codec decode rate inside the top at t = 40 with 20 errors while all channels read: bits
       per cycle per lane (target 64).


Tests that fail today are listed in ``dv/known_issues.txt`` with their reason or measured
figure; they run in their target and are reported without failing it.

Copyback
--------

Top-level tests of copyback (copyback chapter), written from that chapter
(``dv/top/tests/idn_test_cb*.svh``). The environment: the firmware model packs opcode 12
with ``idn_cb_dst_t`` in bytes 16..23 and no scatter list (``idn_cmd``); the reference
model checks the opcode's invalid rules, predicts every completion field (status, failed
and erased masks, retries, corrected-bit total and maximum of the source read's last
attempt, the failing planes of ``PROG_FAIL``) with whole-selection attempts (an attempt
succeeds when every selected sector is clean or corrected at its level; an erased source
sector fails at once, without retry), and after an ``OK`` prediction moves the selected
sectors' corrected data from the source page to the destination page at the destination
``t``. After every ``OK`` copyback the scoreboard checks the destination page on the die as
after any program (data equal to the source's, the destination's address tag and CRC, the
BCH parity of the destination ``t`` from the reference encoder, descrambled with the
destination's seed); after a copyback that ended without its program (a failed read, an
abort or a timeout before the program) the destination planes must still be erased on the
die. A copyback has no scatter list, so no host line is mapped to it and the scoreboard
fails any AXI data read or write it causes (only its descriptor fetch and its completion
write may move). The unit probe also records the codec's encode jobs (tag, sector, ``t``,
address tag): the tests check one encode job per selected sector with the destination
``t`` and address tag. Where a test changes ``t`` the values are 40 and 72 in the
datacenter configuration and 4 and 8 in boot (its ``T_MAX`` is 8). Against this version's
RTL (opcode 12 completes ``INVALID``) every test below fails and is listed in
``dv/known_issues.txt``.

Run on a trial integration of the copyback RTL that is not part of this version (the front
end, die scheduler, recovery engine and DMA parts, the recovery engine's outcome joined to
the scheduler at the top; commits in ``dv/known_issues.txt``). Boot: every test above passed
except ``top_cb_rate_boot``, which stops inside the reset on a DMA assertion for its random
initial state; with three other initial states it passed and printed 10.02 copybacks per
100,000 cycles and 0.41 bytes of sector data per cycle against the bus bound of 3.84 (boot
holds one two-plane copyback in its program quota, so one copyback's latency bounds the
rate). Datacenter (one build): ``top_cb_basic``, ``top_cb_tswitch``, ``top_cb_errors``,
``top_cb_2plane``, ``top_cb_uncorr``, ``top_cb_prog_fail``, ``top_cb_abort``,
``top_cb_order``, ``top_random_cb_s1`` and ``top_cb_rate_dc`` passed; the rate test printed
109 copybacks in a window of 303,664 cycles, 35.89 copybacks per 100,000 cycles and 11.76
bytes of sector data per cycle against the bus bound of 14.87. ``top_cb_reset_dc`` passed in
its corrected version (its destination channel reset inside the program's data input; the
first version's reset fell after it). ``top_random_cb_f1_dc`` failed in two versions by its
own stimulus (a status failure injected on a die whose initial program was still running;
then no status failure injected at all, every data and completion check passing); the
version that drains once before that injection was not yet run in the datacenter
configuration. An earlier scheduler version of that integration failed ``top_cb_order_boot``
and ``top_random_cb_s1_boot`` on its assertion that an offered entry is eligible (a copyback
read entry offered while its block CAM dependency was open).

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test: configuration, list
     - What it checks
   * - | ``top_cb_basic_boot``: boot, make test
       | ``top_cb_basic_dc``: datacenter, make test
     - One-plane copybacks on one channel (the same die to another block, the same block to
       another page, another die of the channel) and across channels, ``t`` unchanged:
       ``OK``, no AXI data, the destination page on the die as above, and a read of the
       destination page posted after the completion returns the source data clean.
   * - | ``top_cb_tswitch_boot``: boot, make test
       | ``top_cb_tswitch_dc``: datacenter, make test-long
     - ``t`` changing: source 40 to destination 72 and 72 to 40 (boot: 4 to 8 and 8 to 4), one
       and two planes, on one channel and across channels: destination areas at columns
       ``i * A(t_dst)`` with the parity of ``t_dst``; every byte the die received for the
       page equals the reference encoding at ``t_dst`` (no byte of the source's spare area)
       and the bytes after the last area are still erased; read back with ``t_dst``.
   * - | ``top_cb_errors_boot``: boot, make test
       | ``top_cb_errors_dc``: datacenter, make test-long
     - Bit errors injected into the source (1, t/2 and t per sector, in the parity and in the
       last lane block): ``OK`` with the source read's corrected-bit total and maximum; the
       destination page holds no bit error, so a read of it completes ``OK`` with zero
       corrected bits and returns data equal to the source's.
   * - | ``top_cb_2plane_boot``: boot, make test
       | ``top_cb_2plane_dc``: datacenter, make test-long
     - Two-plane copybacks, whole pages and sector masks with holes on both planes, on one
       channel and across channels: one two-plane read and one two-plane program of the tag
       (unit probe), the unselected destination sectors still erased, read back.
   * - | ``top_cb_uncorr_boot``: boot, make test
       | ``top_cb_uncorr_dc``: datacenter, make test-long
     - A t+1 sector in the source: without retry ``UNCORR`` with that sector in ``result``,
       no program command to the destination die (command log), the destination page erased,
       every slot free after (free-count probe); with retry clearing at entry ``first + 1``
       (three attempts from ``first``): ``OK``, ``retries`` 2, every selected sector decoded
       once per attempt (unit probe), the default level restored before the completion
       (feature log); retries exhausted:
       ``UNCORR``; an erased source sector (a page programmed on plane 0 only, copied on
       both planes, retry enabled): ``UNCORR`` with the plane-1 sectors in ``result`` and
       ``erased_mask``, no retry, no program.
   * - | ``top_cb_prog_fail_boot``: boot, make test
       | ``top_cb_prog_fail_dc``: datacenter, make test-long
     - A destination program status failure on plane 1 of a two-plane copyback:
       ``PROG_FAIL`` with plane mask 10b, the source page reads back intact; a one-plane
       failure gives 01b; the copyback posted again to another page completes ``OK``.
   * - | ``top_cb_abort_boot``: boot, make test
       | ``top_cb_abort_dc``: datacenter, make test-long
     - Abort at each phase: the read queued behind a long erase of the source die; the read
       streaming out of the die; between read and program, during the re-encode (unit probe:
       the tag's encode jobs) with the destination die busy with an erase; the program
       queued (ready behind that erase); the program past its confirm. Each: one completion
       with the chapter's status (``ABORTED`` for the first three, the program's real status
       for the last two), no program command where the copyback was cut, no AXI data, every
       slot free after, the next command of the tag ``OK``.
   * - | ``top_cb_reset_boot``: boot, make test
       | ``top_cb_reset_dc``: datacenter, make test-long
     - Channel reset during the read (another die of the source channel times out while the
       copyback read is in the array: the read is issued again, at least two read operations
       of the tag, ``OK``); during the program (another die of the destination channel times
       out during the copyback program's data input, placed by a calibration round:
       ``RESET_ABORT`` when the program was taken before the ``TIMEOUT`` event without an
       ``OP_DONE`` before it, else ``OK``; one round must cut it); the source read's own
       timeout with source and destination on one channel (``TIMEOUT``, no program); the
       destination program's own timeout (``TIMEOUT``). Every slot free after, ``CH_RESET``
       per timeout, a copyback on each die involved afterwards. The program waiting in the
       sequencer behind a cache program is ``top_cb_cache_reset`` (below); not built here:
       the error log contents.
   * - | ``top_cb_order_boot``: boot, make test
       | ``top_cb_order_dc``: datacenter, make test-long
     - A read of the destination block (the copied page and another page) posted right after
       the copyback returns the new data; a program of the source page posted before the
       copyback is what it copies; an erase of the destination block posted before it runs
       first; two copybacks crossing each other's blocks run in command order (the second's
       read operation after the first's program operation, unit probe) with the data each
       had to copy.
   * - | ``top_random_cb_s1_boot``: boot, make test
       | ``top_random_cb_f1_boot``: boot, make test
       | ``top_random_cb_s1_dc``: datacenter, make test-long
       | ``top_random_cb_f1_dc``: datacenter, make test-long
     - Random traffic with copybacks mixed in (``+test=cb_random +cb_pct=15``): programs,
       reads with bit errors, copybacks to any die at a random destination ``t`` and erases
       on all dies, four blocks per die (block ``k`` on ring ``k``), with back-pressure;
       ``f1``: with destination and program status failures, t+1 sectors read or copied with
       and without retry, and aborts. The reference model tracks page contents through the
       copybacks; every completion, host byte and programmed or copied page checked, no slot
       leak. Die timeouts: ``top_random_cb_t1`` (below).
   * - | ``top_cb_rate_boot``: boot, make test
       | ``top_cb_rate_dc``: datacenter, make test-long
     - Copyback rate (printed, not checked: the requirements give no copyback figure): a
       stream of two-plane full-page copybacks at ``t = 40`` (boot 8), tR 4,000, tPROG
       12,000, from each die of channel ``2k`` to the same die of channel ``2k + 1``
       (datacenter four pairs, 16 source dies, eight copybacks each, ``PROG_QUOTA`` 352; boot
       one pair, two source dies, eight each, the reset quota), all posted at the start. The
       window starts when every source die has had its first copyback completed and ends
       at the last completion; printed: copybacks in the window, window cycles, copybacks per
       100,000 cycles, bytes of sector data per cycle and the bus bound of the copyback
       chapter (14.87 datacenter, 3.84 boot). Data checked as in ``top_cb_basic``; the last
       destination page of each die is read back.
   * - | ``top_cb_fair_boot``: boot, make test
       | ``top_cb_fair_both_boot``: boot, make test
       | ``top_cb_fair_dc``: datacenter, make test-long
       | ``top_cb_fair_both_dc``: datacenter, make test-long
     - Fairness of the copyback credit hold (front-end chapter, Bar after a release, Shares,
       Bound after a release; ``+test=cb_fair``): ring 0 posts one-plane copybacks from die
       0 to the first die of channel 1 back to back, rings 1..3 reads of their own pages
       (``+rd=src``: of die 0 only; ``+rd=both``: of both dies), weights 1, each ring up to
       a quarter of the tags open, a window of 200,000 cycles after 20,000 of warm-up.
       Checked: each ring's share of the commands the scheduler accepts (unit probe) within
       25 % of its weight share, the lower limit only for a ring at its tag limit in less
       than a tenth of the window's cycles, and at least half of it for every ring; the
       longest interval between two of ring 0's copybacks within ``B`` (with the top level's
       ``LIVE_BOUND`` of 1,000,000: 5,000,468 cycles in boot); every completion and page as
       in ``top_cb_basic``. Measured (this version, with the takes in the round of the
       front-end chapter): datacenter ``+rd=both`` passed, 15 / 15 / 14 / 14 commands of
       rings 0..3 (shares 0.259 / 0.259 / 0.241 / 0.241), longest copyback interval 17,320
       cycles (mean 13,714); ``+rd=src`` passed, 11 / 11 / 11 / 10 (0.256 / 0.256 / 0.256 /
       0.233), longest interval 18,704 (mean 18,356), as before; boot (both passed)
       ``+rd=src`` 37 / 38 / 38 / 38 (0.245 / 0.252 / 0.252 / 0.252), longest interval 6,458
       (mean 5,295), ``+rd=both`` 40 / 37 / 35 / 37 (0.268 / 0.248 / 0.235 / 0.248), longest
       interval 8,290 (mean 5,167), every ring at its tag limit in over 99 % of the window's
       cycles. Before the takes in the round, datacenter ``+rd=both`` failed (11 / 20 / 17 /
       15: ring 1 at 0.317, the
       copyback ring at 0.175). Analysed then with a copy of the test that also prints every
       acceptance: every ring had at least 56 commands waiting in the front end at every
       acceptance (at its tag limit, yet not held by its tags, so the front end's arbitration
       decided the order); a longer window (500,000 cycles: 0.160 / 0.333 / 0.228 / 0.278) and
       another seed (437: 0.172 / 0.276 / 0.259 / 0.293) kept the copyback ring below its
       share; per copyback each reader got about one dispatch on the destination die from the
       bar and the readers shared the source die's credits, which they took while the
       copyback waited for the destination die, in the arbiter's order (ring 1 first after
       the bar's last dispatch, in 13 of 17 rounds): the takes that the round now counts. The
       check's exemption of a ring at its tag limit from the lower limit does not mean, in
       datacenter, that the ring has nothing to dispatch (the copyback ring's 0.175 was not
       flagged); it is kept as it is, since in boot ``+rd=both`` the copyback ring too had a
       copyback waiting in the front end in 93 % of the window's cycles, so an exemption by
       "nothing to dispatch" needs its own derivation.
   * - | ``top_cb_self_boot``: boot, make test
     - A copyback onto its own source page (one and two planes, destination ``t`` equal to
       the source's and not): ``INVALID``, no page read command on the source die, no
       program command; the source page reads back with its data; copybacks that differ in
       the page, the block or the die only complete ``OK`` and read back. Passed.
   * - | ``top_cb_prog_mix_dc``: datacenter, make test-long
     - What copybacks cost the programs of their dies (printed, not checked: the 24 bytes per
       cycle of the requirements are for programs alone): the program acceptance setup
       (``top_acc_prog_dc``: 12 two-plane pages on every die, ``t`` = 40, tPROG 12,000,
       ``PROG_QUOTA`` 352, no back-pressure) with a two-plane copyback after pages 1, 4, 7
       and 10 of each die, from that die to the same die of the next channel. Printed: the
       programs' AXI bytes per cycle over the whole run and the steady window (as in
       ``top_acc_prog_dc``) beside 24; checked: every copyback ``OK``, every completion and
       page. Measured (this version, test runner without coverage; passed): 384 programs
       and 128 copybacks, all ``OK``; the programs' bytes 19.19 per cycle over the whole
       run (657,263 cycles) and 17.96 in the steady window (13.39 and 12.14 over 941,903
       cycles before a copyback with a busy source die ranked as a busy die's; 7.93 and
       7.42 over 1,590,447 cycles before the program order let programs past a waiting
       copyback), against the programs alone (``top_acc_prog_dc``): below 24; while the
       copybacks run beside the programs their bus time bounds the programs at 17.8
       (copyback chapter, Throughput; README, Targets missed).
   * - | ``top_cb_feat_tmo_boot``: boot, make test
       | ``top_cb_feat_tmo_dc``: datacenter, make test-long (``+mode=same``)
     - A timeout of a copyback's set features in its retry sequence: a t+1 source sector
       cleared at retry entry 3, retry from entry 2, the die's first set features after the
       first attempt never ends: ``TIMEOUT``, no program command, ``CH_RESET``, ``ERR_LOG``
       with the die timeout of the source die and the tag, every slot free; the same
       copyback again without the fault ``OK`` after two retries, read back; a read of the
       source die ``OK``. Boot: destination on the other channel; datacenter: on the source's
       channel. Boot passed; the datacenter form was not run in this version.
   * - | ``top_cb_cache_reset_boot``: boot, make test
       | ``top_cb_cache_reset_dc``: datacenter, make test-long
     - A copyback program waiting in the sequencer behind a cache program during a channel
       reset: die 1 held by a long erase while a program and a copyback (from the first die
       of channel 1) to it are posted, so the program runs as a cache program with the
       copyback's program as its follower; the read timeout of a hanging read of die 0 is
       placed (calibration round) between the channel's take of the copyback program and its
       data input. Per round the program and the copyback ``RESET_ABORT`` when taken before
       the ``TIMEOUT`` event without ``OP_DONE`` before it, else ``OK``; ``CH_RESET``; every
       slot free. One round must hit the copyback program waiting (taken, no data input).
       Boot passed: calibration took the program (cache) at cycle 20,299 and the copyback's
       program at 20,305, its data input at 21,014; the first reset round's ``TIMEOUT`` at
       20,485 found the copyback program taken and waiting, both completed ``RESET_ABORT``.
       The datacenter form was not run in this version.
   * - | ``top_random_cb_t1_boot``: boot, make test
       | ``top_random_cb_t1_dc``: datacenter, make test-long
     - The random copyback test with die timeouts (``+test=cb_random_tmo +tmo_pm=30
       +unc_pm=100``): one at a time, a read that never becomes ready on an idle die, every
       second one a copyback's source read; the command completes ``TIMEOUT`` (a copyback
       without its program); from its posting until 5,000 cycles after its completion every
       command touching its channel may be cut (any of ``OK``, ``RESET_ABORT``, ``UNCORR``,
       ``TIMEOUT`` on the hung die; unchecked, its pages unknown after). At least three
       timeouts, one of them a copyback. During the commands a timeout is due while fewer
       than 1 + 3 n / ncmd were injected after n commands (it waits for an idle die, posting
       nothing meanwhile), but only while no window is open, so a long window can carry a
       run past its last command short of them; such a run then posts the missing ones after
       its last command, with nothing else outstanding, one at a time and the copyback
       first: the source is the first die and block, in order, with a programmed page on
       plane 0 (for a copyback with an erased page of the same block on the die of the same
       index on the next channel), else die 0 (and die 0 of channel 1) get those pages by an
       erase and a program. For every hanging command the log gives the cycles from its
       posting to its dispatch to the scheduler and to its read's offer to the channel (unit
       probe). Status failures and aborts are not combined with timeouts in this test. Boot
       passes with its three timeouts posted during the commands (one a copyback's source
       read; 34 commands relaxed by a reset; 141 completions checked). The datacenter form
       posts two during its commands: the second, a copyback posted after 120 commands with
       162 outstanding, is dispatched to the scheduler 30,740 cycles after its posting and
       its read offered to the channel after 182,858, so its window is still open at the
       last command; the third is posted after the last command; it passes (291 completions
       checked).

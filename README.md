# Idaho-NFC

An eight-channel NAND flash controller IP in hand-written SystemVerilog: 32 dies, 256
queued commands, BCH correction of 4 to 72 bits per 1 KiB sector selected per command, an
AXI4 master and APB4 registers. The specification is in `doc/` (reStructuredText, start at
`doc/index.rst`); the register header and a small driver are in `sw/`.

## Block diagram

```
            APB4 -> apb bridge -> regs/irq -> (control and status to every unit)
                                     |
  host AXI4 <-> axi bridge <-> axi master (ID pools, arbitration)
                                ^        ^            ^
                         ring fetch   completion     DMA <---------------+
                                |      writer <--+    ^                  |
                           front end (tag table) |    | sector delivered |
                                |                |    |                  |
                          die scheduler <-> recovery engine <-- correction & check
                                |                                ^
                        channel sequencer x N_CH                 | error blocks
                                |                        Chien search engines
                          PHY adapter x N_CH                     ^ locator
                        (pack, scramble, credits)        solver pool + dispatcher
                                |                                ^ syndromes
                 +--------------+-------- buffer manager <--> codec lanes
                 v                    (banked sector SRAM,    (encoder/syndrome)
            NAND PHY                   free list, arbiter)
```

clk_host (500 MHz) carries the AXI4 and APB4 ports and the host halves of their bridges;
clk_core (400 MHz) carries everything else. Every crossing goes through a common cell.

## Configurations

| Field                         | datacenter (`idn_top_datacenter`) | boot (`idn_top_boot`) |
|-------------------------------|-----------------------------------|-----------------------|
| channels x dies per channel   | 8 x 4                             | 2 x 2                 |
| AXI data width                | 512                               | 64                    |
| tags (queued commands)        | 256                               | 16                    |
| submission / completion rings | 4 / 4                             | 4 / 4                 |
| codec lanes x bits per cycle  | 4 x 64                            | 1 x 16                |
| key equation solvers          | 4 (37 PEs)                        | 1 (5 PEs)             |
| Galois field                  | GF(2^14)                          | GF(2^13)              |
| sector                        | 1 KiB                             | 512 B                 |
| t range                       | 4..72                             | 4..8                  |
| page per plane / planes       | 16 KiB / 2                        | 2 KiB / 2             |
| buffer slots                  | 384                               | 16                    |

Both are values of one configuration struct (`idn_cfg_t` in `rtl/common/idn_pkg.sv`);
`idn_top` takes it and the struct types as parameters. A third value, `IDN_CFG_DATACENTER_2K`
(datacenter with 2 KiB sectors over GF(2^15), eight 64-bit lanes, five solvers of 37 PEs,
192 slots, eight PHY beats), is defined for the next release; only the codec units build and
run in it so far (codec unit benches), and it has no shipped top.

## Features

* Command model: four submission rings of 64-byte descriptors with doorbells, weighted
  round-robin ring fetch with descriptor prefetch, per-ring bandwidth regulators (two token
  buckets per ring, read and program data), a tag table of `NUM_TAGS` entries, abort by tag,
  completions of 16 bytes with a phase bit written out of order to four completion rings,
  one coalesced completion interrupt (count and timeout) and one error interrupt.
* Die scheduler: per-die queues of eight, two-plane merge, reads before programs with
  program and erase suspend, a block CAM per die that keeps same-block order, cache reads and
  cache programs, read-retry sequences through a 16-entry table with restore of the default
  read level, all-or-nothing page reservations in the buffer with a program quota.
* Channel per NAND bus: command, address and data cycles from a programmable opcode table
  (ONFI reset values), every NAND timing a register in core cycles, die interleaving with
  read starts, status polls and short operations inserted between the sectors of another
  die's data output, cache read and cache program pipelines, change write column for sector
  holes, status polling at a programmable interval, per-kind timeouts and channel reset;
  PHY adapter with four DQ beats per cycle, page-seeded scrambler, zero count for erased
  pages, credited FIFOs.
* BCH codec: lanes of MPCN sub-LFSRs that encode and compute syndromes with a t-select
  feedback, a pool of folded inversionless Berlekamp-Massey solvers (t iterations, reversed
  locator), one MPCN Chien engine per lane over the shortened length with root-count check,
  correction by read-modify-write only after the root count matched, CRC-32 over data and
  metadata, address-tag check, erased-page detection; t from 4 to `T_MAX` per command.
* Recovery engine: read retry, program and erase status failures, die timeouts with channel
  reset, AXI SLVERR and DECERR, aborts; every tag's completion only after every unit dropped
  its state of that tag.
* AXI4 master (32 reads and 16 writes outstanding on distinct IDs, INCR bursts split at 4 KiB)
  behind an asynchronous bridge; DMA with scatter lists of up to eight segments; APB4 register
  file behind a handshake bridge; raw reads and programs for diagnostics.
* Next release, built so far: the per-ring bandwidth regulators (above); XOR parity across
  dies (`rtl/xor`, four contexts of one two-plane page in datacenter, one in boot) with
  accumulating reads, accumulate-only reads, the XOR read-out to host memory (rebuild of a
  lost page by firmware: clear, accumulate-only reads of the survivors, read-out), the
  per-context wait of a read-out on its accumulates, poison with the XOR_POISONED status, the
  XOR_CTX registers and the XOR_POISON interrupt, accumulating programs (stream 0 from the
  program fetch) and parity programs (slots filled from the context), in both
  configurations; copyback with decode and re-encode (opcode 12: the source page read,
  corrected and retried as any read, then re-encoded in its slots with the destination's t,
  address tag and scrambler seed and programmed, no host data moved; `doc/copyback.rst`),
  in both configurations, with a fairness bar on the front end's copyback credit hold and
  a copyback onto its own source page refused as invalid. Started: the codec at 2 KiB
  sectors over GF(2^15) (generated tables, galois vectors, codec unit benches; no top yet)
  and the SECDED encoder and decoder cells for data-path protection (`doc/protection.rst`;
  not yet on any RAM).

## Layout

```
rtl/common  package, typedef macro, common cells (FIFOs, synchronizers, RAM wrappers, arbiters)
rtl/regs    APB4 bridge, register file, interrupt coalescing
rtl/axi     AXI clock-domain bridge and AXI4 master
rtl/fe      front end: ring fetch, descriptor check, bandwidth regulators, tag table,
            completion writer
rtl/sched   die scheduler: die queues, block CAM, bus choice, retry sequences
rtl/rec     recovery engine
rtl/seq     channel sequencer (idn_chan is the channel: sequencer and PHY adapter)
rtl/phy     PHY adapter: packing, scrambler, zero count, credited FIFOs
rtl/buf     buffer manager
rtl/codec   BCH codec: lanes, solver pool, Chien search, correction; generated tables
rtl/dma     DMA
rtl/xor     XOR engine (next release)
rtl/top     idn_top and the two shipped tops with flat ports
dv/         benches per unit, NAND PHY and die models, top-level environment, BCH vectors,
            formal proofs (dv/formal), mutants (dv/mutants), gate-level benches of the boot
            netlist (dv/gls)
lint/       lint harnesses and waivers (each with its reason)
syn/        SDC, flow settings and unit tops for make synth; layout settings for make pnr
sw/         register header and driver
```

## Build and test

The test command (what `.ci/run` runs after checking its tools and installing the Python
packages it uses):

```
make -j4 lint elab test formal && make mutants coverage
```

* `make lint`: Verilator `-Wall` and slang on every lint harness in `lint/tops.txt` in both
  configurations and on both shipped tops; Verible format check.
* `make elab`: Yosys (`read_slang`) on the same tops: no latch, no combinational loop, no
  undriven or multiply driven net.
* `make test`: every test of `dv/tests.txt` under Verilator with assertions on, each bench
  built once with line, branch and covergroup coverage (the datacenter top bench with its
  covergroups only: its line and branch points are not built); tests in
  `dv/known_issues.txt` run and are reported without failing the target. Of the datacenter
  top-level tests, six run here (smoke, t = 72, random traffic, XOR rebuild, copyback,
  abort); the others are in `make test-long`, and their boot versions are here.
* `make formal`: SymbiYosys proofs (`dv/formal`): synchronous FIFO, round-robin and weighted
  round-robin arbiters, credit counter, one-hot encoder, asynchronous FIFO pointers and
  flags, the buffer manager's all-or-nothing reservation grant, the scheduler's retry
  request queue and the SECDED cells (every single error corrected, every double error
  flagged, at 16 and 32 data bits); each property also runs as concurrent SVA in the simulations.
  An undecided
  or timed-out proof fails the target.
* `make mutants`: the 30 one-line RTL faults of `dv/mutants/mutants.txt` (deliberate test
  bugs, drawn once with shuf; command and seed in the table), the four planted by hand
  before the draw (p1 to p4) and one planted for a directed test (p5), each applied to a
  copy of the tree and run against its unit test in the smallest configuration that has the
  line; prints the verdict of every row and the counts, and fails unless every mutant is
  killed by its test's own check, assertion or cycle watchdog, proved equivalent by eqy, or
  one of at most two waived rows (each with its reason).
* `make coverage` (after `make test`): line and branch coverage of `rtl/` merged over every
  test of `make test` whose bench has line points (all but the datacenter top bench, which
  the report names), per unit and in total, against 90% (`COV_MIN`); exclusions with their
  reasons in `dv/coverage_exclusions.txt`; the covergroup bins of both top benches with the
  reason for every bin not hit. A missing data file fails the target, except that of a
  failing test of the known-issues list (its simulation stops first), which is reported and
  not counted.
* `make test-long`: the datacenter top-level tests of `dv/tests_long.txt` (the acceptance
  measurements and the long datacenter list), same runner; not run by CI.
* `make synth`: synthesis and slow-corner timing per run of `syn/runs.txt` with the stock
  OpenROAD flow (`$FLOW_HOME`, platform asap7); not run by CI.
* `make pnr`: layout of the boot configuration's units with the stock flow (see Layout
  results below); a run with `BLOCKS` (the flow's block mode: `pnr_codec`, `pnr_chan`, run by
  name) lays out its parts as blocks first and then the parent's glue with the blocks as
  macros; not run by CI.
* `make gls`: the gate-level checks of the boot configuration (integration chapter,
  Gate-level checks): the flow's synthesis of `idn_top_boot`, its netlist started from X in
  Icarus (no X on a control output in 200 core cycles after the reset release) and
  `top_smoke_boot` on the netlist in Verilator, with the platform's standard-cell models
  (in Verilator its logic cells and behavioral models of its flops, checked against the
  platform's by the target); not run by CI. On this version both checks pass (31 minutes
  with the netlist up to date: X start 1 minute; the test's Verilator build 30 minutes and
  9.5 GB, its run 23 s).
* `make vectors`: regenerates the fixed-seed BCH vectors in `dv/tests/cases` with the
  galois package.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys with yices
and bitwuzla, eqy, the OpenROAD flow, Icarus Verilog 13 (make gls), Python 3 with galois and numpy.

CI time. `make -j4 lint elab test formal` runs four targets side by side: the tests take JOBS
slots (default: all cores), lint and elaboration a quarter of JOBS each, formal two; then
`make mutants` (JOBS at a time) and `make coverage` (a merge of the data files, seconds). The
test runner keeps one pool of JOBS slots for builds and tests, starts the longest chain first
(costs in `dv/scripts/costs.txt`), compiles the Verilator run-time objects once for all
benches (`dv/scripts/objcache.sh`) and builds every bench at -O1, with line, branch and
covergroup coverage (the datacenter top bench with its covergroups only, in eight output
groups); the mutant benches are built without coverage instrumentation. Measured on this
version (`.ci/run` rehearsal on a clean clone with an empty HOME, 8 cores, with a layout
and `make test-long` at four jobs beside it): the whole run 55 minutes wall-clock, 173
CPU-minutes (user and system time); of `make test`, builds 57 CPU-minutes and tests 64 (the
datacenter tests 26); `make mutants` 7.8 minutes wall-clock, 33 CPU-minutes. On a shared
machine CPU time runs above its figure on a quiet one, so a quiet run is expected lower, but
not measured. The target is 30 minutes on 8 cores and 90 on 2: from these CPU-minutes two
cores would take about 86 minutes (not run on two cores); the last landing's CI run took
30.5 minutes on 8 cores: missed (Targets missed).

## Status

Release 1 (the requirements' features, both configurations) is in the RTL and runs at the
top level in both shipped configurations; release 1.0 is not declared: make pnr has laid out
only part of the boot configuration (Layout results) and the known issues below remain. Of
the next release, the per-ring bandwidth regulators are built and tested at the top in both
configurations; XOR parity is built and tested at the top in both configurations for reads,
accumulate-only reads, the XOR read-out (rebuild of a lost page), accumulating programs and
parity programs, with the abort and outcome rules of the XOR engine chapter (an abort
removes a waiter in any phase and releases its lock; every accumulate that does not end OK
poisons its context before any waiter reads it; no poison or word of a failed read lands
after the next clear), each tested at the top in boot; copyback is built and tested at the
top in both configurations, with a fairness bar on its credit hold that follows the rings'
weights. Of 2 KiB sectors over GF(2^15) the codec is built and tested in its unit benches;
of data-path protection the SECDED cells; eight PHY beats per cycle is not built. The
constraints give every port a minimum delay, so a hold check at a port can fail (Layout
results). What runs:

* Unit benches, each written from the specification: common cells, codec lane, key equation
  solver, Chien search, the whole codec against galois vectors, buffer manager, die
  scheduler (liveness assertion on every die-queue entry, a model of the slot pool, retry
  sequences, a program waiting for its two-plane partner's data), channel with the NAND PHY
  and die models (read starts, status polls and short operations inserted between the
  sectors of a data output, several polls at one boundary, cache pipelines, change write
  column, channel resets and aborts while an output is paused, retry re-reads), recovery
  engine (tag reuse in the first possible cycle, corrected-bit totals), AXI master and
  bridge, front end (token buckets and regulated dispatch), DMA (entry counts at 400 cycles
  of host latency, acceptance of a reused tag, the XOR stream and read-out paths), XOR
  engine (with the stream-1 cancel race, `xor_s1_cancel`), the XOR program side (stream 0,
  parity fill and context read selector with aborts at every phase, `xprog_*`), SECDED
  cells (every single and double error of a 64-bit codeword); copyback in the scheduler,
  front-end (with the credit hold's fairness), recovery-engine and DMA benches; the codec
  units in the datacenter_2k configuration against GF(2^15) galois vectors.
* The top-level class-based environment (AXI memory model and protocol checker, APB agent,
  firmware model with ring restart and immediate tag reuse, NAND models per channel,
  reference model with its own BCH codec, scoreboard, unit probe recording t per decode job
  in the solvers and Chien engines, covergroups) runs end to end against `idn_top` in both
  configurations; at the end of every test each die must be back at its default read level.
  An XOR context model checks read-out data and parity pages; the top-level XOR tests
  rebuild lost pages bit for bit (`doc/testplan_xor.rst`); after every copyback the
  destination page is checked on the die (data, address tag, CRC and parity of the
  destination t, descrambled with the destination seed) and no AXI data moves for it.
  `doc/testplan_top.rst` lists every top-level test.
* `make test` (`.ci/run` rehearsal on a clean clone with an empty HOME, of this version's
  RTL and benches, on this 8-core machine shared with a layout and `make test-long`): 544
  tests, 543 passed; of `dv/known_issues.txt`, `codec_tput_t72_2k` failed as listed. Lint
  (26 Verilator, 86 slang runs), elaboration (26) and `make formal` passed. The whole
  `.ci/run` took 55 minutes wall and 173 CPU-minutes (CI time, Targets missed).
* `make test-long` (127 tests: the datacenter top-level tests and six datacenter scheduler
  tests), run to its end on this version's RTL (four jobs, benches built without coverage,
  so the runner's cover summary fails as it must; `IDN_TEST_TIMEOUT=5400` for the machine's
  load: a layout, two syntheses and the `.ci/run` rehearsal beside it; 285 CPU-minutes with
  the two bench builds, 82 minutes wall): 126 passed; of `dv/known_issues.txt`,
  `top_acc_dq_dc` failed as listed. Figures in Measured figures and Targets missed.
* `make formal`: 24 runs, all passed in the `.ci/run` rehearsal (wall-clock limit 1,200 s
  per proof). The SECDED proofs use bitwuzla; parameters, properties and engines are in the
  common cells chapter and the buffer and scheduler chapters.
* `make mutants`: 30 mutants drawn with `shuf -n 80 --random-source=<(yes 20261219)` over
  5,455 candidate lines (15 control, 15 other, all run in the boot configuration) and the
  five planted by hand (p1 to p4 before the draw, p5 after it for `dma_drain_edge`): 32
  killed by their tests, 1 proved equivalent by eqy, 2 waived with their reasons in the
  table (m11, a read-modify-write hazard term of the correction unit, and m28, a retry
  condition of the recovery engine: each differs only on inputs the interface rules exclude;
  argued, not proved), no survivor (`.ci/run` rehearsal of this version: 469 s wall at 8
  jobs, 1,963 CPU-seconds on the loaded machine; the mutant benches are built without
  coverage instrumentation). m14 (`run_q` of the codec dispatcher reset to 1: jobs taken
  while the reset is applied) is killed by its new test `codec_reset_offer_boot`. Rows m07,
  m10, m36, m38 and m40 follow their lines through a rename or a realignment.
* `make coverage` over `make test` (the rehearsal's data): 99.5% of the RTL's lines (6,545
  of 6,581) and 97.9% of its branches (2,817 of 2,878), counted over every bench but the
  datacenter top bench (covergroups only), target 90% each (a branch: each arm of an if,
  with an else that is not written, each case item and both arms of every `?:`; a line: an
  RTL line with a Verilator point, hit if any point on it ran); lowest units: regs 98.2% /
  96.4%, rec 98.9% / 94.9%, xor 98.5% / 95.3%; the points not hit are listed by the report
  (mostly unreachable defaults and single stall arms). Exclusions: code inside the
  simulation-only guard (assertions, RAM models) and functions called only in localparam
  initializers. Covergroups: boot 74 of 77 bins (the three not hit are t = 17, 40 and 72,
  outside the boot range); datacenter 34 of 77 from the six datacenter top tests of `make
  test`, each bin not hit named with the `make test-long` test that hits its scenario.
* Planted faults: the four faults planted by hand before the draw are rows p1 to p4 of the
  mutant table, and p5 planted by hand after it for `dma_drain_edge_boot` (the DMA delivery
  path's same-cycle inherit term dropped); `make mutants` runs them beside the 30 drawn
  rows: all five killed (`.ci/run` rehearsal). Drawn rows still to come are drawn by
  `dv/mutants/draw.sh` (shuf, and a fixed list of fault operators), never chosen by hand.

## Measured figures

Each figure names the test that measured it (cycles are core cycles at 400 MHz). Targets
are the requirements', or the specification's where a row says so. Top-level rows: the
datacenter top, `make test-long` on this version's RTL; the boot figures `make test`
(`.ci/run` rehearsal); unit-bench rows: `make test` (`.ci/run` rehearsal), each test checking
its own figure, or earlier versions where the unit did not change.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| Top: two-plane 16 KiB cache reads on 32 dies, tR 4,000, 20 errors per sector, t = 40, 100-cycle AXI latency, four pages per die: steady window (middle half of the data) / whole run (printed) | >= 26 B per cycle | 28.02 / 26.27 B per cycle | `top_acc_read_dc` |
| Top: the same reads at a fixed AXI latency of 400 cycles: steady / whole run (printed) | >= 26 B per cycle | 27.99 / 25.63 B per cycle | `top_acc_read_lat400_dc` |
| Top: DQ busy on every channel, 20,000-cycle window, random 4 KiB reads of programmed pages, one outstanding per die, t = 40, 100-cycle AXI latency | >= 80% | **68.0%** worst channel (missed; known issue) | `top_acc_dq_dc` |
| Top: codec, last codeword beat to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 350 / 11 | `top_acc_codec_dc` |
| Top: sequential two-plane programs, tPROG 12,000, 12 pages per die, PROG_QUOTA 352, bytes taken from AXI: whole run (first doorbell to last program data beat read) / steady window | >= 24 B per cycle | 28.31 / 28.08 B per cycle (24.83 / 24.54 with programs reserved in command order) | `top_acc_prog_dc` |
| Top: the same programs at a fixed AXI latency of 400 cycles | >= 24 B per cycle | 28.35 / 28.15 B per cycle (23.30 / 22.56 with programs reserved in command order) | `top_acc_prog_lat400_dc` |
| Top: codec lane rate while a lane has work (worst lane), t = 40 with 20 errors, all channels reading (specification) | 64 bits per cycle per lane | 64.00 on every lane (63.95 with a two-entry lane job queue) | `top_codec_tput_dc` |
| Top: R/B# high to the die's status poll during other dies' data output, against the measured sector output time + POLL_INT + 4 (specification) | within the bound | datacenter: 173 polls, worst 337 cycles, 0 above the bound (and 0 above the nominal 358); boot: 7 polls, worst 173, 0 above the bound or the nominal 202 | `top_poll_lat_dc`, `top_poll_lat_boot` |
| Top: the same for a die whose suspend start waits for the bus when its R/B# rises (program / erase suspend; specification) | within the bound | datacenter (t = 5, bound 329): worst 303 / 285 cycles over 8 / 10 polls; boot (bound 202): 165 / 182 over 6 / 10 | `top_susp_poll_dc`, `top_susp_poll_erase_dc`, `top_susp_poll_boot`, `top_susp_poll_erase_boot` |
| Top: outstanding AXI transfers on distinct IDs, reads / writes, also with whole-page host buffers | 32 / 16 | 32 / 16 | `top_host_dc` |
| Top: per-ring regulators, bytes in a 100,000-cycle window, rings 1 and 2 limited to 2 B per cycle with a 32 KiB burst (limit 232,768 + one command), ring 3 under its limit | at most the limit; ring 3 within 2% of its rate unregulated | rings 0..3: 1,048,576 / 196,608 / 196,608 / 819,200 (ring 3: 819,200 unregulated) | `top_regulator_dc` |
| Top: the read setup of `top_acc_read_dc` with every read accumulating into the four XOR contexts (and the contexts read out and checked): steady / whole run (printed) (specification) | >= 26 B per cycle | 28.05 / 25.72 B per cycle | `top_xor_tput_read_dc` |
| Top: the program setup of `top_acc_prog_dc` with every program accumulating into the four XOR contexts (and the contexts read out and checked): whole run / steady window (specification) | >= 24 B per cycle | 28.28 / 28.08 B per cycle | `top_xor_tput_prog_dc` |
| Top: copyback rate, a stream of two-plane copybacks from each die of four source channels to the same die of its pair's destination channel, t = 40 (specification; no figure in the requirements) | printed, not checked (bus bound 14.87 B per cycle) | 35.36 copybacks per 100,000 cycles, 11.59 B of sector data per cycle | `top_cb_rate_dc` |
| Codec bench: last codeword beat into the lane to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 360 / 24 | `codec_latency_dc` |
| Codec bench: four lanes, back-to-back sectors, t = 40 with 20 errors | 64 bits per cycle per lane | 64.00 on every lane | `codec_tput_dc` |
| Codec bench boot: t = 8 with 8 errors / clean sector | (none) | 325 / 15 cycles | `codec_latency_boot` |
| Codec bench boot: one lane, t = 8 with 4 errors | 16 bits per cycle | 16.00 | `codec_tput_boot` |
| Key equation solver, one sector at t = 72 / t = 40 | at most 2 cycles per iteration | 145 / 81 cycles | `kes_dc` |
| Channel bench: DQ busy, 20,000-cycle window (one channel, four dies, every die's next read queued) | 80% | 84.3% | `chan_dq_busy_dc` |
| Channel bench: two-plane cache program chain, per page (data input 8,834, tPROG 11,020) | close to max of the two | 11,070.0 cycles | `chan_cache_prog_pipe_dc` |
| Channel bench: two-plane cache read chain, per page (data output 8,832, tR 11,020) | close to max of the two | 11,026.0 cycles | `chan_cache_read_pipe_dc` |
| Channel bench: R/B# high to status poll, worst / bound, several polls due in one sector | within the bound | 302 / 358 cycles | `chan_bus_poll_dc` |
| Channel bench: R/B# high to status poll of a die whose suspend start waits behind another die's data output, program / erase suspend | within the bound | 58 / 56 cycles, bound 358 (boot 166 / 164, bound 202) | `chan_susp_poll_dc`, `chan_susp_poll_boot` |
| DMA bench: delivery to host memory, 100 / 400 cycles of fixed memory latency | 26 B per cycle | 62.21 / 35.54 B per cycle (16 writes outstanding at 400) | `dma_tput_dc`, `dma_tput_lat400_dc` |
| DMA bench: program fetch from host memory, 100 / 400 cycles | 24 B per cycle | 64.00 / 60.04 B per cycle (32 reads outstanding) | `dma_tput_prog_dc`, `dma_tput_prog_lat400_dc` |
| XOR engine bench: one accumulate stream, 1,024 words | one word per cycle | 1,024 cycles, no stall | `xor_tput_dc` |
| Codec bench, datacenter_2k configuration (2 KiB over GF(2^15), eight lanes): last codeword beat to sector result, t = 72 with 72 errors / clean sector (specification) | <= 560 / <= 24 cycles | 515 / 24 | `codec_latency_2k` |
| Codec bench, datacenter_2k: eight lanes, back-to-back sectors, t = 40 with 20 errors / t = 72 with 40 errors (specification) | 64 bits per cycle per lane | 64.00 / **45.80** (known issue) | `codec_tput_2k`, `codec_tput_t72_2k` |
| Front-end bench: copyback credit hold, one ring posting copybacks back to back and three posting to the held dies, equal weights: each ring's share of dispatches / longest copyback wait against the bound (specification) | within 25% of 0.25 / within the bound | 0.241 to 0.258 / 120 of 1,366 cycles (boot: 0.233 to 0.262 / 260 of 2,713) | `fe_cbfair_dc`, `fe_cbfair_boot` |
| Front-end bench: the same with unequal weights, five fixed rounds (weights 1, 3, 6, 7 and others), readers posting only to the held dies: each ring's share / longest copyback wait (specification) | within 25% of its weight share / within the bound | every share from 0.97 to 1.02 times its weight share / at most 193 of 2,142 cycles | `fe_cbfair_w_dc` |

The top-level codec latency counts from the decode job (the last codeword beat has landed)
to the sector result, less the lane's streaming time of the codeword.

## Synthesis

`make synth` (stock OpenROAD flow on ASAP7, Yosys with the slang front end, OpenSTA at the
slow corner WC on the synthesized netlist, ideal clocks, no wire load; clk_core 2,500 ps,
clk_host 2,000 ps). The boot top, the datacenter lane and the datacenter scheduler are
mapped module by module (the flow's hierarchical synthesis). RTL as in `syn/results.md`
("this" is this version's RTL of that unit; "previous" the previous version's, "earlier" an
earlier version's, whose logic of that unit is this version's: this version changed the
sequencer, in the channel, and none of the other units).

| Run | RTL | Cells | Macros | Area (um^2) | WNS (ps) | Worst path |
|-----|-----|------:|-------:|-----:|----:|------------|
| boot | this | 483,453 | 41 | 72,721 | +346.9 | `u_sched/g_die[0].u_die/u_ent/ent_o[95] -> g_die[0].u_die/cand_o[155]` (55 cells) |
| dc_regs | earlier | 17,445 | 0 | 2,314 | +841.0 | `reg_req_i[39] -> cq_restart_q[3]` (18 cells) |
| dc_apb_bridge | earlier | 1,048 | 0 | 180 | +1198.6 | `state_q[3] -> apb_rsp_o[13]` (3 cells) |
| dc_axi_master | earlier | 32,132 | 0 | 4,581 | +510.9 | `axi_rsp_i[521] -> rd_req_ready_o[1]` (13 cells) |
| dc_axi_bridge | earlier | 95,104 | 0 | 13,987 | +954.7 | `m_axi_rsp_i[530] -> u_unit.u_w.g_ram.u_ram.rd_data_o[100]` (11 cells) |
| dc_fe | previous | 60,919 | 30 | 14,434 | +52.9 | `ring_regs_i[656] -> cpl_req_ready_o` (22 cells) |
| dc_dma | earlier | 101,448 | 21 | 17,361 | +653.1 | `u_unit.u_dlv.u_iss.cur_o[1] -> sgl_tag_o[0]` (20 cells) |
| dc_sched | previous | 1,000,090 | 6 | 123,537 | +144.3 | `op_ev_i[583] -> g_die[30].u_die/rel_o[5]` (31 cells) |
| dc_rec | earlier | 20,466 | 10 | 5,401 | +682.8 | `ev_i[71] -> sec_res_ready_o` (9 cells) |
| dc_xor | earlier | 46,851 | 16 | 50,023 | +822.5 | `cmd_i[2] -> cmd_ready_o` (6 cells) |
| dc_xor_rdo | earlier | 4,901 | 0 | 635 | +861.1 | `ro_valid_i -> ro_ready_o` (3 cells) |
| dc_chan | this | 55,753 | 0 | 7,926 | +547.9 | `ctl_i[845] -> u_unit.u_seq.g_die[1].u_die.poll_q[4]` (28 cells) |
| dc_buf | earlier | 175,614 | 480 | 186,617 | +244.2 | `req_i[1049] -> req_ready_o[13]` (15 cells) |
| dc_kes | earlier | 121,662 | 0 | 15,205 | +1374.9 | `u_unit.hp_q -> u_unit.acc_b_q[10]` (23 cells) |
| dc_chien | earlier | 157,794 | 0 | 24,787 | +1054.3 | `u_unit.nblk_q[0] -> loc_ready_o` (12 cells) |
| dc_corr | earlier | 134,162 | 36 | 26,800 | +453.4 | `kill_i[88] -> u_unit.g_fold[2].u_q.u_wq.g_ram.rd_ptr_q[1]` (20 cells) |
| dc_lane | earlier | 210,344 | 0 | 30,824 | +978.0 | `syn_ready_i -> u_unit/u_rd/u_word_fifo/g_flop.mem_q[1][492]` (23 cells) |

Every run meets its clock. This version's rows: the boot top +346.9 ps (483,453 cells)
against +233.8 (484,113) in the previous version: its worst path had run from the channel's
walker through the channel reset's flush into every die context's job request and on through
the arbiter to the walker; the die contexts' requests are no longer gated by the flush (the
arbiter grants nothing while it runs), so the worst path is now in the scheduler's die
engine (with the request gated, the first forms of the suspend withdrawal gave +200.6 and
+209.4). The channel +547.9 ps against +613.6: worse by 65.7 ps, its worst path from the
control inputs to a die context's poll timer (the first-check delay against T_WB plus the
R/B# latency, a ripple of adder and comparator cells), logic this version did not change;
over the five forms of this version's change synthesized, the channel's WNS ranged from
+547.9 to +647.9, each time on a path from the control inputs. The scheduler (+144.3) and the front end (+52.9) are of the previous version's RTL,
unchanged since.

Boot cells per unit instance (make synth RUNS=boot of this version, from each module's own
cells times its instances in the hierarchical statistics, checked against the total):
scheduler 151,630, both channels 87,978, codec 67,062, front end 49,268, DMA 35,182, AXI
bridge 21,743, AXI master 21,357, register file 15,570, recovery engine 14,168, buffer
manager 6,785 (with its macros), XOR engine 5,542, its read-out unit 5,240, glue 1,928.

## Layout results

`make pnr` (stock OpenROAD flow on ASAP7; the boot configuration unit by unit from one
config include and one SDC: the synthesis SDC with the reset's recovery and removal checks
from placement on; corners WC and BC; hold repair with a 10 ps margin; `syn/pnr.sh` reads
the flow's reports and fails on a missing section, an unparsed figure, an unfinished run, a
routing DRC violation or a negative slack). The boot top is 483,453 cells (make synth
RUNS=boot of this version), past 40,000, so layout goes unit by unit; this machine fits
about 60,000 cells per run. Slacks in ps of the routed design (setup WNS, hold WHS, reset
recovery and removal
included), at 400 MHz core and 500 MHz host:

| Unit | Cells | Area (um^2) | Utilization | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Run time | Constraints |
|------|------:|-----:|-----:|-------:|-------:|-------:|-------:|----:|-----:|-----|
| APB bridge (`pnr_apb_bridge`, both clocks) | 1,436 | 209 | 46.9% | +1008.5 | +11.3 | +1221.2 | +6.4 | 0 | 15 min, 1.3 GB | this version |
| codec part: dispatch (`pnr_codec_disp`) | 1,743 | 158 | 61.3% | +134.9 | +37.7 | +606.8 | +6.2 | 0 | 12 min, 1.3 GB | this version |
| scheduler part: channel share (`pnr_sched_share`) | 2,694 | 295 | 46.6% | +730.4 | +20.7 | +874.6 | +7.5 | 0 | 11 min, 1.7 GB | this version |
| scheduler part: operation builder (`pnr_sched_bld`) | 3,802 | 501 | 49.0% | +657.2 | +21.7 | +843.7 | +8.5 | 0 | 23 min, 1.9 GB | this version |
| scheduler part: retry request queue (`pnr_sched_rtq`) | 5,320 | 713 | 42.1% | +1081.8 | +25.6 | +1434.0 | +10.7 | 0 | 30 min, 2.4 GB | this version |
| scheduler part: reservation unit (`pnr_sched_res`) | 5,734 | 567 | 49.7% | +250.7 | +22.2 | +659.0 | +9.0 | 0 | 21 min, 2.2 GB | this version |
| scheduler part: event path (`pnr_sched_evq`) | 7,690 | 1,071 | 42.3% | +708.3 | +34.1 | +872.3 | +11.1 | 0 | 64 min, 3.6 GB | this version |
| front-end part: ring fetch (`pnr_fe_fetch`) | 6,196 | 970 | 45.5% | +635.0 | +26.9 | +828.6 | +8.1 | 0 | 42 min, 2.5 GB | this version |
| front-end part: tag table (`pnr_fe_tags`) | 6,753 | 1,675 | 49.9% | +1142.3 | +36.6 | +1462.5 | +10.0 | 0 | 61 min, 2.7 GB | this version |
| channel part: sequencer (`pnr_seq`) | 23,933 | 2,974 | 43.4% | +341.8 | +23.7 | +734.2 | +6.7 | 0 | 50 min, 8.0 GB | this version |
| channel part: PHY adapter (`pnr_phy`) | 18,638 | 2,595 | 42.2% | +606.1 | +18.9 | +816.9 | +9.5 | 0 | 93 min, 6.3 GB | this version |
| codec part: Chien engine (`pnr_chien`) | 10,134 | 1,510 | 42.3% | +1071.8 | +30.5 | +1442.5 | +10.8 | 0 | 62 min, 4.0 GB | this version |
| AXI master (`pnr_axi_master`) | 22,060 | 2,964 | 42.3% | +395.9 | +14.3 | +724.9 | +9.1 | 0 | 116 min, 6.9 GB | this version |
| AXI bridge (`pnr_axi_bridge`, both clocks) | 19,604 | 2,863 | 42.1% | +522.7 | +28.9 | +988.0 | +11.3 | 0 | 120 min, 6.6 GB | this version |
| buffer manager (`pnr_buf`, 10 macros) | 10,507 | 4,739 | 42.7% | +326.3 | +38.9 | +701.1 | +7.7 | 0 | 103 min, 5.1 GB | this version |
| DMA (`pnr_dma`) | 35,876 | 7,514 | 41.8% | +649.5 | +18.6 | +905.0 | +7.0 | 0 | 234 min, 12.3 GB | this version |
| codec part: correction unit (`pnr_corr`) | 19,211 | 2,685 | 41.6% | +620.9 | +30.4 | +832.5 | +10.5 | 0 | 84 min, 6.1 GB | this version |
| front-end part: completion writer (`pnr_fe_cpl`) | 15,621 | 2,198 | 41.9% | +126.1 | +16.3 | +603.5 | +8.9 | 0 | 108 min, 5.5 GB | this version |
| codec block: dispatch (`pnr_codec/idn_syn_codec_disp`: the block's settings, routed to M5 under its own grid, run on its own, so no abstract) | 1,743 | 158 | 61.2% | +181.9 | +33.8 | +622.3 | +6.0 | 0 | 9 min, 1.3 GB | this version |
| codec part: lane (`pnr_lane`; unit top without three status outputs, see below) | 18,886 | 2,631 | 42.2% | +645.3 | +25.1 | +1241.3 | +10.1 | 0 | 91 min, 6.1 GB | this version |
| front-end part: dispatch (`pnr_fe_disp`) | 23,377 | 3,130 | 45.2% | +368.6 | +22.5 | +706.3 | +7.9 | 0 | 121 min, 7.1 GB | this version |
| register file (`pnr_regs`) | 21,621 | 2,521 | 46.9% | +376.9 | +23.3 | +1081.1 | +8.7 | 0 | 66 min, 6.6 GB | this version |
| codec part: solver pool (`pnr_kes_pool`) | 17,284 | 2,188 | 40.8% | +1058.5 | +33.0 | +1437.3 | +9.3 | 0 | 72 min, 10.4 GB | this version |

Constraints: rows marked *this version* are of the constraints of the integration chapter
(Reference flow): every port delay measured from a reference flop of the unit's own clock
tree (its propagated latency at each corner), a maximum of 30% of the period, a minimum of
0 ps on inputs and -45 ps on outputs, so that a hold check at a port can fail (the paths
between laid-out units: scheduler to channel, codec to buffer manager, the NAND PHY
interface), and the `clk_host`/`clk_core` crossings bounded by 2,000 ps both ways.
RTL: this version changed the sequencer (`pnr_seq`, laid out on this version's RTL);
`pnr_sched_res` was laid out on the RTL of the reservation unit's last change (the previous
version's copyback rank), `pnr_fe_disp` on that of the front end's die credits (the same
version); the other rows' units did not change since their rows' runs (the DMA row is the
first of its unit's RTL with the XOR stream and read-out paths: 35,876 cells against 25,867
in its row of an earlier RTL and constraints); the recovery engine, the XOR engine and its
read-out unit and the per-die engine have never been laid out.

Cells are the final standard cells (taps, ties, clock tree and repair buffers included);
time and memory are the whole flow's and its largest step's, on a shared machine (the
*this version* rows with `NUM_CORES=2`, up to six layouts at a time beside syntheses and
simulations, at a load average of 6 to 24 on the 8 cores; the sequencer and the reservation
unit, laid out in this version, with `NUM_CORES=4` and 2 beside `make test-long` and the
`.ci/run` rehearsal). To keep the machine's memory,
some runs were stopped for a while in detailed routing and continued (the DMA about 49
minutes, the front-end dispatch about 27, the completion writer about 13, the lane about 12,
the correction unit about 4; included in their times), and two runs ended in detailed
routing were run again from their global routing (the register file, killed by the machine
running out of memory, and the solver pool, ended to free memory; their time is that of the
second run). Each row routed every net with no router violation and meets setup and hold at
both corners.

The ports' hold checks of the *this version* rows (`syn/pnr_report.tcl`: worst hold slack
from an input / to an output, WC and BC, ps; they are within WHS): APB bridge inputs +11.3 /
+6.4 (the host reset's removal check; data inputs +20.0 / +8.9), outputs +75.3 / +12.0;
codec dispatch inputs +37.7 / +6.2 and outputs +62.9 / +6.2 (WC: the reset's removal check
and a path from `dec_job_i` through to `acc_slot_o`; BC: `enc_job_i` through to
`lane_job_o`); scheduler channel share inputs +20.7 / +7.5 (the reset's removal check; data
inputs +27.7 / +11.7), outputs +84.4 / +15.9; scheduler operation builder inputs +21.7 /
+8.5 (a RAM data input at WC, `chan_tmo_i` through to `cancel_o` at BC), outputs +73.6 /
+8.5; scheduler retry request queue inputs +25.6 / +10.7 (the reset's removal check; data
inputs +13.6 at BC), outputs +75.8 / +12.4. The hold repair inserted 26 buffers in the APB
bridge, 277 in the codec dispatch, 25 in the channel share, 7 in the operation builder and
56 in the retry request queue. The later rows: reservation unit inputs
+22.2 / +9.0, outputs +70.9 / +9.6 (184 hold buffers); event path inputs +34.1 / +11.1,
outputs +75.1 / +11.1 (7); ring fetch inputs +26.9 / +8.1, outputs +73.0 / +8.2 (431); tag
table inputs +36.6 / +11.1, outputs +71.9 / +10.0 (2,764: its RAM macros' write data come
from its ports, integration chapter, Layout); sequencer inputs +23.7 / +6.7, outputs +63.0 /
+6.7 (99); PHY adapter inputs +18.9 / +10.6, outputs +69.9 / +9.5 (137); Chien engine
inputs +30.5 / +10.8, outputs +77.7 / +14.1 (162); AXI master inputs +14.3 / +9.1 (the
reset's removal check), outputs +74.0 / +10.8 (163); AXI bridge inputs +28.9 / +11.3 (data
inputs; the reset's removal check +31.1 / +15.0), outputs +72.5 / +12.1 (26); buffer manager
inputs +38.9 / +7.7 (data inputs; removal +46.0 / +18.0), outputs +69.6 / +7.7 (160); DMA
inputs +18.6 / +10.5 (the reset's removal check at WC, a data input at BC), outputs +69.1 /
+7.0 (466); correction unit inputs +30.4 / +10.5, outputs +76.2 / +15.5 (8); completion
writer inputs +16.3 / +8.9, outputs +62.4 / +8.9 (12); codec dispatch block inputs +33.8 /
+6.0, outputs +62.3 / +6.0 (277); lane inputs +25.1 / +10.1, outputs +72.8 / +10.7 (190);
front-end dispatch inputs +22.5 / +7.9 (data inputs; the reset's removal check +45.6 /
+24.4), outputs +66.7 / +8.4 (967); register file inputs +23.3 / +8.7 (the reset's removal
check at WC), outputs +73.1 / +10.9 (57); solver pool inputs +33.0 / +13.0, outputs +74.4 /
+9.3 (317). The hold repair may insert up to the part's instance count in buffers
(`IDN_HOLD_MAX_BUFFER_PERCENT`,
`syn/pnr.mk`); with OpenROAD's default of 20% the tag table's run stopped in its clock-tree
step at 802 buffers. The same APB bridge layout with the earlier constraints (make pnr,
rerun on this version) had +475.2 / +540.0 from the inputs and +862.0 / +724.1 to the
outputs, margins by construction; on the netlist of make synth RUNS=dc_apb_bridge (OpenSTA
at WC, ideal clocks, no hold repair; make synth reports these paths and does not check them)
the worst port hold slack is +742.5 from an input and +838.5 to an output with the earlier
constraints, -7.5 and +43.5 with this version's, and the setup WNS +1198.6 with both. The
codec dispatch's setup WNS at WC is +134.9 against +223.1 before: its worst path runs from
`dec_job_i` through to `lane_job_o`, now with hold buffers and the reference flop's 86 ps of
latency on the input side.

The units past what one run fits in this machine's memory (front end, channel, codec,
scheduler) are laid out by their parts (each distinct sub-module instance once, its ports
timed with the same SDC's delays; the paths between parts through the unit's glue are timed
only by `make synth` of the whole unit): the front end's whole run was killed twice by the
machine running out of memory in detailed routing.

Earlier runs of this version (make pnr, the earlier constraints; rows above, on a machine
shared with seven simulation jobs and a synthesis): the ring fetch and the tag table reruns,
now to the end of the flow (their RTL is unchanged since the earlier runs that stopped in
the stream merge); the block mode of the stock flow for a unit laid out by parts
(`syn/pnr.mk`, `syn/pnr_blocks.tcl`, `syn/pnr_block_pdn.tcl`; runs `pnr_codec` with the
dispatch, lane, solver pool, Chien engine and correction unit as blocks, and `pnr_chan` with
the sequencer and PHY adapter): each block routes up to M5 under its own power grid and
becomes a LEF abstract with a timing model per corner, and the parent's synthesis replaces
each laid-out sub-module by its block after checking their ports. Of it, only the codec's
dispatch block ran to its abstract (with the earlier constraints; the row above is the
block's settings run on its own with this version's, which `syn/pnr.sh` lays out to its
final report without an abstract). The solver pool block was stopped after 71
minutes in its first detailed-routing pass; a scratch parent (outside the project: the
dispatch block and a register of glue) got through block substitution, macro placement, the
block's power connection, placement and clock tree, and then failed global routing on
congestion twice (overflow 50 at 40% utilization, 827 at 10%), nearly all of it within 10 um
of the block: the dispatch block is 18.2 um square with 469 pins on M4 and M5 (6.4 pins per
um of edge). Not tried: a larger die for such a block, pins on more layers, or the dispatch
left in the parent's glue.

Every row is of this version's constraints. Never laid out: the recovery
engine, the XOR engine and its read-out unit, the scheduler's per-die engine, the codec and
channel parents (`pnr_codec`, `pnr_chan`) and the boot top as one run with unit blocks. The
gate-level checks (make gls) ran on the synthesized boot netlist of an earlier version, not
on this version's; no routed netlist was simulated. Integration chapter, Reference flow, for the
constraints, and Layout, for the settings, the block mode and the reset checks, and
Gate-level checks.

## Known issues

Failing tests (listed in `dv/known_issues.txt`; they run and are reported, and do not fail
their target):

* `codec_tput_t72_2k`: the datacenter_2k codec's lane rate at t = 72 with 40 errors, 45.80
  bits per cycle per lane against 64 (the correction unit's one buffer port; Targets
  missed).
* `top_acc_dq_dc` (make test-long): the DQ-busy acceptance at the requirement's conditions
  (t = 40, pages programmed with data, one read outstanding per die, 100-cycle AXI latency):
  worst channel 68.0% against 80% (Targets missed).

Targets missed:

* Layout (make pnr) of the boot configuration: 22 runs routed clean at both corners (Layout
  results: six units whole, the codec's five parts, five of the scheduler's, the channel's
  two, the front end's four) and one block of the block mode (the codec's dispatch), all
  with this version's constraints (port hold checks); the block mode's parent runs
  (`pnr_codec`, `pnr_chan`) and the boot top with unit blocks not reached (a scratch parent
  failed global routing on the pin density at its block twice);
  the recovery engine, the XOR engine and read-out unit and the scheduler's per-die engine
  not laid out. The gate-level checks ran on an older netlist. Release 1.0 is
  not declared.
* Copyback cost to programs (`top_cb_prog_mix_dc`, make test-long, printed beside the
  program acceptance's 24 B per cycle; two attempts, listed): the program setup of
  `top_acc_prog_dc` with a two-plane copyback after pages 1, 4, 7 and 10 of every die to the
  same die of the next channel moves the programs' data at 19.19 B per cycle over the whole
  run and 17.96 in the steady window (657,263 cycles against 445,280 for the programs
  alone), all 128 copybacks `OK`. First attempt (previous version): a die offers the
  programs behind a copyback at the head of its program order that cannot be granted yet,
  7.93 / 7.42 before, 13.39 / 12.14 after; second attempt (this version): a copyback whose
  source die has an active program or erase ranks as a busy die's in the program choice,
  19.19 / 17.96 (scheduler chapter, Reservations; copyback chapter, Throughput). The target
  is out of reach while the copybacks run beside the programs: they take 32 of a channel's
  80 page times of bus, which bounds the programs at 17.8 B per cycle then; 24 needs about
  three quarters of the copybacks' bus time after the programs' last data. Not done: a
  quota share for copybacks, a priority of programs over copybacks beyond the rank.
* CI time (two attempts, missed): the last CI run of a landing took 30.5 minutes on 8 cores
  against 30; the `.ci/run` rehearsal of this version took 173 CPU-minutes (55 minutes wall
  on a machine shared with a layout and `make test-long`), about 86 minutes on two cores
  against 90 by that count (not run on two cores; the previous version's rehearsal, on a
  machine with more beside it, counted 244). The earlier attempts: five datacenter
  scheduler tests moved to `make test-long` (their boot versions stay), the mutant benches
  built without coverage; measured and rejected: ccache (a mutant usually changes the
  model's headers, so its objects miss), -O0 (the datacenter top tests run at least 3.9
  times slower). The largest
  parts are the bench builds (57 CPU-minutes in this rehearsal) and the tests (64, of which
  the datacenter 26); the
  per-die scheduler engine is a third of the datacenter top's C++, so its restructuring is
  the next lever.
* DQ busy (acceptance: random 4 KiB reads, one per die, every channel's DQ bus at least 80%
  busy over 20,000 cycles, datacenter, t = 40): 68.0% on the worst channel (channels 68.0 to
  72.4%; the design's DQ_BUSY and the PHY models' count agree within 7 cycles; seed 32,
  `top_acc_dq_dc`, make test-long, on this version's RTL, the same per channel as on the
  previous version's; 81.1% in earlier versions was measured at t = 72 on erased pages). A
  die's round trip is 6,347 cycles on average: command 24, tR 4,001, ready to its data 268,
  data out 1,157, last data to last sector result 198, to the data's write response 146,
  completion and its reap 107, firmware 13, submission to the scheduler 188, scheduler to the
  channel's first command beat 246; four dies of 1,115 bus cycles each give 70%. With no bus
  contention and this completion path the ceiling is 76.7%; 80% needs a round trip of at
  most 5,575 cycles, about 140 cycles of decode, DMA, front end and scheduler beyond the fixed
  AXI and interrupt steps, against 668 measured. First attempt: the T_RHW hold of other dies'
  data output only when the finishing die has its next operation pending (66.8%, rejected);
  the next candidates are a shorter decode-to-DMA path and a resume without the column
  change.
* datacenter_2k codec: the lane rate at t = 72 with 40 errors is 45.80 bits per cycle per lane
  against 64 (`codec_tput_t72_2k`, known issue): the correction unit writes every word in
  error through one buffer port at two port cycles per word, about 48 port cycles per
  34-cycle sector time; a second correction port (buffer manager and top) or corrections
  through the lanes' ports is the fix, not started.
* Area: the boot top synthesizes to 483,453 cells (make synth RUNS=boot of this version;
  484,113 in the previous version), still far past what two channels, 16 tags and one 16-bit
  lane need: the scheduler is 151,630 cells, the two channels 87,978, the codec 67,062
  (Synthesis). Below the 60,000 cells of one layout run neither the scheduler nor the codec
  fits; that needs architecture work (fewer or shared per-die engines, a cheaper CAM, a
  smaller per-die candidate record; for the codec the error-word queue in a macro or a
  restructured solver).

Weaknesses found by the tests, by review or by reasoning, not fixed:

* Scheduler turns and holds: the bounds of this version's mends (eight read grants before a
  held program head, four programs before a waiting erase, die-wide operation or read behind
  a cache chain) are the design's choices; the requirements give no figure, and the tests'
  bounds (`sched_pgstarve_*`, `sched_erstarve_*`, `top_rsv_hot_*`, `top_erase_hot_*`) are
  derived from them. The reads held for a program head wait for the slots in use to drain
  (a read data output each), and a program whose credit already returned may still go at the
  program turn while the erase does not fit the in-flight bound.
* Scheduler copyback: the bench checks only that a program granted before an older copyback
  of its die is no copyback, not that the copyback could not be granted then; how often the
  scheduler bench reaches the rule was not measured.
* Sequencer: a suspend whose start job is granted before its die's R/B# rises, or in the
  first cycle the synchronized R/B# shows high, is dropped in the job's command step after
  the job's CE# switch; R/B# rising within the synchronizer latency before that step is left
  open by the sequencer chapter (the suspend then reaches a die that has just finished).
* Channel: a two-plane operation's wait for R/B# inside its start job and its busy phase
  after the last confirm each have the whole per-kind limit, so such an operation can be busy
  for up to twice the limit before TIMEOUT (chosen so that no operation that finishes today
  times out); a limit that expires in the cycle R/B# rises ends the job normally and the reset
  follows.
* Abort: a program aborted after its data is in (PROG_READY) and before the channel issued
  it runs and completes with its real status (scheduler chapter; `top_xor_abort_acc`'s
  "ready" phase expects it), while the architecture's rule reads "a program past its confirm
  finishes; ABORTED otherwise": the documents disagree on that window.
* Top-level tests of this version's mends: `top_abort_hole_boot` passes before and after the
  PHY adapter's decode-job mend (the codec takes channel 0's jobs at the data-output rate, so
  the adapter's queue never fills at the top); only `chan_dec_room` reproduces that fault.
  The PHY model's suspend check in `top_susp_wb` allows T_WB + 3 cycles where the sequencer
  waits T_WB + 4, one cycle looser; `top_read_hot`'s 20,000-cycle bound per program and
  `top_plane_tmo`'s limit + 10,000 are the tests' margins, not specified figures.
  `chan_reset_confirm` never places the reset flush before a start job's grant
  (`chan_reset_pend` covers that case). `top_acc_dq_dc` reads four four-sector regions per
  die at random, not every page.
* Scheduler: the channel share counts a channel's landed sectors from the decode-job
  handshakes and clears the count when a read's data output ends, a timeout or a reset; a
  read aborted during data output leaves its landings counted until then, and a retry
  reservation is not counted at all; both only make the share more permissive.
* Scheduler: the chain release of a timed-out read assumes a read times out only in its busy
  phase, as the sequencer does today (asserted).
* Scheduler: the CUT event choice is the one choice across the dies that acts on the entries
  in its own cycle (one OR gate from the entry registers); `sched_pool_quota_dc` runs 17%
  longer with the registered offers (470,491 against 401,236 cycles), not analysed.
* Channel: polls chained at one sector boundary cost about 108 cycles each, so with two or
  more polls due a die seen ready early in a sector can exceed one sector's output time plus
  the poll interval (no test hits it); the four data bytes of get features are not inserted
  into another die's output; a pause right after a column change issues the change again.
* Channel: after a change write column (85h) the data waits for both T_ADL and T_CCS; the
  test of a program flushed while its start job waits for the bus (`chan_reset_pend_*`)
  finds that cycle by trying successive issue times.
* Codec: every corrected sector pays about two cycles per error word after the root count
  (the write-back waits for it).
* DMA: the boot configuration keeps eight program-sector and eight delivery entries (half its
  16-slot buffer), fewer than its AXI IDs.
* Bandwidth regulators: a charge in the three cycles in which a bucket is being enabled is
  dropped; no register reads a bucket's level; raw commands are charged by their selected
  sectors, not their raw bytes; the guarantee is rate x window + burst + one command.
* XOR engine: its two streams share one word per cycle; a clear or read-out holds the
  streams of every context, and while an accumulate with clear waits for a sweep the front
  end's dispatch waits (up to a whole context read-out). Every accumulate whose command ends
  with any status but OK poisons its context, also when none of its words reached the
  context (an accumulate aborted while queued or timed out before its data): stricter than
  the rule's "if any of its words reached it", so such a stripe's parity must be rebuilt by
  firmware although it is intact. The stream-1 ordering of a failed read (its delivery entry
  retires only after its stream words left the DMA; the engine holds a cancel while a
  stream-1 word of the context is in flight) is made by the unit bench on the engine's side
  only (`xor_s1_cancel`); no bench makes the DMA's half of that race (its assertions and the
  `dma_*` runs check it), and `top_xor_clear_race_unc_boot` passes on the RTL without the
  fix too (its read's words drain long before its completion). The timing of the new paths
  (the held cancel into the word count, the per-entry word counts, the outcome count's
  compare) is argued, not yet laid out; `idn_dma_dlv` is 614 lines with comments. Left open
  by the specification and avoided by the tests: whether an erased sector counts as good for
  an accumulate-only read, whether die, page and t are checked on a read-out. The program
  side's bench (`xprog_*`) drives the whole DMA with the selector beside it; it checks
  poisons and end words per context by count, not per program, and covers no raw program,
  copyback fetch or stream-1 delivery.
* Scheduler: programs reserve by a channel-balanced choice (each die's oldest queued program;
  an idle die on the least loaded channel first; every sixteenth take round-robin over all
  offering dies). The scheduler bench's liveness bound was derived for command order and not
  re-derived for this choice; in `sched_pool_quota_dc` the longest program wait rose to
  409,456 cycles behind 386 grants (126,319 behind 140 in command order), still within it.
* Tests that depend on their random trajectory: `top_multi` assumes the second of four
  programs is the one that fails, and the status failure of the random test's `+sfail_pm`
  forms (`top_random_f*`, `top_random_m*`) relies on an in-run fallback (the next program or
  erase that can take one once half the commands went without), which a run of the
  `top_random_m2_boot` seed on a copy of the bench with its retry reads turned off (a
  shifted trajectory; not a listed test) missed: no status failure injected. With
  `+abort_fault` the aborted retry read and the aborted timed-out read are posted by the
  test itself after the last command when the run took none, and `top_random_cb_t1` posts
  the die timeouts it still lacks after its last command; in `top_random_m1` about half of
  the draws are skipped behind its two program timeouts. (`dma_random_s2_dc` failed when the
  bench's random stream was shifted: the DMA bench's scoreboard marked a program in error
  when its error beat reached the DMA, the DMA marks it when that beat is written into its
  slot; fixed in the bench, and the shifted stream and two seeds of a sweep that also failed
  are tests now: `dma_random_s2_shift_dc`, `dma_random_s3_dc`, `dma_random_s4_dc`.)
* Copyback: the front end's credit hold now has a fairness bar (a ring records the hold at
  most its weight's number of times in a row; then every other ring waiting for a held die
  gets its weight's dispatches first; front-end chapter, with the bound of a copyback's
  wait), and counts each ring's dispatches to the held dies in the holder's round against
  its share: in `fe_cbfair_*` every ring is within 25% of its weight share. With readers
  that post part of their reads to other dies, a copyback ring of weight 1 took up to 1.38
  times its weight share in scratch runs of the random bench (eight seeds, 261 shares, one
  outside the tolerance: a reader whose head is a read of another die at a release is owed
  nothing in that bar, and takes outside a round are not counted); outside a round rings
  waiting for the same die have no share guarantee (a waiting ring does not request, so the
  arbiter's turn passes it). The front-end bench's bound for a copyback's wait after a bar
  uses the number of other rings where the specification's B uses the sum of their weights
  (stricter with unequal weights; kept). `top_cb_fair` exempts a ring at its tag limit from
  the lower share limit; in datacenter such a ring still has commands waiting in the front
  end (before this version's takes in the round the copyback ring's 0.175 in
  `top_cb_fair_both_dc` was not flagged; top-level test plan); kept, as an exemption by
  "nothing to dispatch" needs its own derivation for boot. A holder waiting on its own
  bucket keeps the hold. With
  reads to a copyback's destination die as well (seed 414 of `top_cb_fair`, not a listed
  test), the copyback's program waited 189,906 cycles in an earlier version, before this
  version's die turn and reservation head rule; not rerun at that seed (the listed
  `top_cb_fair_both_boot` now passes). A program entry
  waiting for its read's outcome (`CB_WAIT`) counts as an active program of its die in the
  program choice; pending copyback fetches are taken oldest first per die, round-robin over
  the dies; a die whose oldest entry in program order is a copyback that cannot be granted
  offers the programs behind it, of other blocks; the scheduler bench checks only that
  such a program is no copyback (its grant order check allows a program before any older
  copyback of its die), not that the copyback could not be granted meanwhile; the cost of
  copybacks to programs, measured by `top_cb_prog_mix_dc` (make test-long), is past the
  program figure (Targets missed).
  `top_random_cb_t1` never combines timeouts with status failures or aborts, and
  commands on the reset channel are accepted with any outcome; a timeout of a copyback's set
  features is tested at the top (`top_cb_feat_tmo`) but not in the scheduler bench.
  In `top_random_cb_t1_dc` the hanging copyback (source die 12, idle, destination die 18;
  posted with 162 commands outstanding, nothing posted after it until its read reached the
  channel) was dispatched to the scheduler 30,740 cycles after its posting and its source
  read offered to the channel after 182,858 (unit probe), below the top level's liveness
  assertion bound of 1,000,000 cycles (it did not fire); where it waited was not analysed.
* Scheduler copyback: two copyback assertions restate their own logic (the rule "a
  suspended die or a retry sequence never runs a copyback read" has no independent RTL
  check; the scheduler bench's channel model checks it); the insert's sector-count range
  check skips copyback read entries; a read entry stores a stale partner index (unused);
  the copyback head's read-entry flag and the fetch grant are now registered (one cycle
  more each) without a timing report that showed them.
* Scheduler bench: the liveness bound is derived per kind of test (scheduler chapter, Liveness:
  an offering die is taken within 16 x NUM_DIES program takes, an entry has at most DIE_Q_DEPTH
  programs of its die ahead; with copybacks the chain of waits crosses dies; with the die's
  turns each entry also waits for at most six overtaking programs and ten overtaking reads per
  operation ahead of it): datacenter 9,543,650 cycles without copyback at the default quota,
  35,994,400 at a one-page quota, 327,317,280 and 1,942,651,680 with copybacks; boot 8,218,400
  and 19,600,800. They are sound but far looser than the single 3,833,760 of an earlier version,
  so a stall is caught much later, and in a datacenter copyback test the wall-clock limit ends a
  stalled run first; the RTL assertion holds the configuration's largest bound. `CB_BOUND`
  (167,040) is the bench's own derivation (twice the read's wait plus its attempts).
* Gate-level checks (make gls): zero-delay simulations; the Verilator run uses the project's
  own models of the platform's flops (the platform's did not build in the machine's memory),
  compared with the platform's in Icarus on every run; the X check holds the AXI ready
  inputs high; they ran on the netlist of the RTL two versions back (before the scheduler's
  program choice, the XOR programs and copyback), not on this version's netlist.
* Descriptor: eight segments of at most 4 KiB hold 32 KiB, so in the datacenter configuration
  no raw command names a whole two-plane page; firmware splits such a page into two commands.
* Top-level environment: no t+1 error pattern that the decoder miscorrects was found above
  t = 4 (4,000 fixed-seed tries at each of t = 17, 40 and 72; a random t+1 pattern is
  miscorrected with a probability of about 1e-20 at t = 17), so heavier miscorrecting
  patterns (a codeword of the shortened code less t of its bits) stand in and the CRC catches
  each; no top-level test times a read out during its data output (the sequencer cannot);
  the firmware model's polling mode set before its initialization loops; the regulator test
  reads erased pages only.
* Verification: the retry queue proof closes with two tags only; the buffer allocation proof
  leaves out next-slot lookups and chain releases; the asynchronous FIFO proof models the
  synchronizers as ideal flop chains; the mutant runner places a fault by a unique text match,
  so repeated lines (reset conditions) are under-drawn; the datacenter covergroup bins come
  from the datacenter tests of `make test` only (45 of 77 bins).
* Style: payload registers (about 100 always_ff blocks outside rtl/common) have no reset by
  design, control state is reset; the two-clock RAM wrapper's body is a flop array (no
  dual-clock macro exists in the platform); idn_pkg (962) and idn_top (900) are above 600
  lines (definitions and wiring), and so are, counting comments and assertions, the
  scheduler's idn_sched_die (1,094 since copyback), idn_sched (840), idn_sched_sel (618) and
  idn_sched_res (607), the recovery engine's idn_rec (732), the channel's idn_seq (824),
  idn_seq_bus (733) and idn_seq_die (640), the register file (697), the front end's
  idn_fe_disp (619), idn_buf_alloc (620) and idn_dma_dlv (601): not yet split.
* Synthesis: the memory limit of the flow is raised to 8,192 bits for the boot top and the
  lane and to 16,384 for the AXI bridge (its asynchronous FIFOs in flops).
* Elaboration: the Yosys check let a temporary double driver pass during development
  (Verilator and slang caught it); it is not a complete multiple-driver check on its own.

* datacenter_2k, found while building its codec: the zero-bit count field (`IDN_ZCNT_W`, 14
  bits) cannot count the 17,528 bits of a 2 KiB codeword at t = 72, so the PHY's count would
  wrap and a sector with many zeros could be taken as erased; the field, the PHY counter and
  `ERASED_THRESH` need 15 bits (not changed: it changes a register field of the shipped
  configurations). Outside the codec the units are not simulated in datacenter_2k; slang
  elaborates every lint harness in it except the front end (`idn_fe_disp`: its 16-bit
  regulator charge cannot hold 32 sectors of 2 KiB).
* SECDED cells: the codeword stops at 64 data bits (a 128-bit codeword's matrix exceeds
  slang's constant-evaluation limit); the logic depths in the protection chapter are counted
  from the source, not synthesized; three or more errors can be miscorrected (the code's
  limit), checked against the bench's model only; the cells' proof uses the bitwuzla solver
  (yices stalled on an earlier form of the cells).
* Layout block mode: a block's pin count sets its smallest size (the codec's dispatch block,
  469 pins on 18.2 um of edge, congests its parent); blocks are routed up to M5, which made
  pin access slow; every parent run regenerates each block's abstract at its start (the
  stock rule names a `_typ.lib` that the two-corner abstract step does not write); whether
  the timing models' reset-pin checks carry recovery and removal was not verified; the
  channel parent lacks the R/B# synchronizer's exception, which sits inside the PHY block.

Not built yet (next release): the datacenter_2k top and every unit but the codec at 2 KiB
sectors, eight PHY beats per cycle, data-path protection on the RAMs (only the SECDED cells
are built), its registers and the read-refresh hint.

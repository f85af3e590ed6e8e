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
| key equation solvers          | 4 (37 PEs)                        | 1 (9 PEs)             |
| Galois field                  | GF(2^14)                          | GF(2^13)              |
| sector                        | 1 KiB                             | 512 B                 |
| t range                       | 4..72                             | 4..8                  |
| page per plane / planes       | 16 KiB / 2                        | 2 KiB / 2             |
| buffer slots                  | 384                               | 16                    |

Both are values of one configuration struct (`idn_cfg_t` in `rtl/common/idn_pkg.sv`);
`idn_top` takes it and the struct types as parameters.

## Layout

```
rtl/common  package, typedef macro, common cells (FIFOs, synchronizers, RAM wrappers, arbiters)
rtl/regs    APB4 bridge, register file, interrupt coalescing
rtl/axi     AXI clock-domain bridge and AXI4 master
rtl/fe      front end: ring fetch, descriptor check, tag table, completion writer
rtl/sched   die scheduler: die queues, block CAM, bus choice, retry sequences
rtl/rec     recovery engine
rtl/seq     channel sequencer (idn_chan is the channel: sequencer and PHY adapter)
rtl/phy     PHY adapter: packing, scrambler, zero count, credited FIFOs
rtl/buf     buffer manager
rtl/codec   BCH codec: lanes, solver pool, Chien search, correction; generated tables
rtl/dma     DMA
rtl/top     idn_top and the two shipped tops with flat ports
dv/         benches per unit, NAND PHY and die models, top-level environment, BCH vectors
lint/       lint harnesses and waivers (each with its reason)
sw/         register header and driver
```

## Build and test

The test command (what `.ci/run` runs after installing the Python packages it uses):

```
make lint elab test
```

* `make lint`: Verilator `-Wall` and slang on every lint harness in `lint/tops.txt` in both
  configurations and on both shipped tops; Verible format check.
* `make elab`: Yosys (`read_slang`) on the same tops: no latch, no combinational loop, no
  undriven or multiply driven net.
* `make test`: every test of `dv/tests.txt` under Verilator with assertions on; tests in
  `dv/known_issues.txt` run and are reported without failing the target.
* `make formal`: SymbiYosys proofs of the synchronous FIFO, the round-robin arbiter and the
  credit counter (not run by CI).
* `make vectors`: regenerates the fixed-seed BCH vectors in `dv/tests/cases` with the
  galois package.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, Python 3
with galois and numpy.

## Status

Every unit of the block is written at final widths and wired into `idn_top`; both shipped
tops lint (Verilator `-Wall`, slang) and elaborate (Yosys) with no unit tied off. What runs:

* Unit benches, each written from the specification: common cells (with SymbiYosys proofs
  of the FIFO, arbiter and credit counter), codec lane, key equation solver, Chien search,
  the whole codec against galois vectors, buffer manager, die scheduler, channel (sequencer
  and PHY adapter) with the NAND PHY and die models, AXI master, front end and DMA.
* The top-level class-based environment (AXI memory model and protocol checker, APB agent,
  firmware model, NAND models per channel, reference model with its own BCH codec,
  scoreboard) runs end to end against `idn_top` in both configurations: program then read
  with injected bit errors (smoke), reads at every t with 0, t and t+1 errors, program and
  erase status fail, AXI errors, and in boot the rest of the list.
* `make test` runs every test of `dv/tests.txt`; the datacenter top-level tests of
  `dv/tests_long.txt` (random traffic, the four acceptance measurements and the rest of the
  datacenter list) are not in it and have not been run to a verdict: the datacenter top
  model simulates at roughly a hundred core cycles per second, which does not fit the CI
  time limit (`make test-long` runs them).
* Planted faults (`dv/faults/`, deliberate test bugs applied to a copy, never to the
  product; `bash dv/faults/run_faults.sh`, not part of CI): a flipped bit of the encoder
  matrix (caught by `lane_dc_t4`), a flipped bit of the CRC fold matrix
  (`codec_vectors_boot`), the scheduler's same-block hold removed (`sched_rand_boot`) and
  the completions of reads dropped (`top_smoke_boot`, by its watchdog): each was caught
  when last run, before the lane's read-ahead change of this version.

Not done yet: the ASAP7 reference flow (no synthesis or timing run), coverage closure
(covergroups exist in the top-level environment, no report), formal beyond the common
cells, mutation testing.

## Measured figures

Each figure names the test that measured it; all run under `make test` (cycles are core
cycles at 400 MHz). Targets are the requirements'.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| Codec: last codeword beat into the lane to sector result, t = 72 with 72 errors | <= 400 cycles | 322 | `codec_latency_dc` |
| Codec: same, clean sector | <= 24 cycles | 24 | `codec_latency_dc` |
| Codec: four lanes, back-to-back sectors, t = 40 with 20 errors | 64 bits per cycle per lane | 64.00 | `codec_tput_dc` |
| Codec boot: t = 8 with 8 errors / clean sector | (none) | 302 / 15 cycles | `codec_latency_boot` |
| Codec boot: one lane, t = 8 with 4 errors | 16 bits per cycle | 16.00 | `codec_tput_boot` |
| Key equation solver, one sector at t = 72 / t = 40 | at most 2 cycles per iteration | 145 / 81 cycles | `kes_dc` |
| Channel: DQ busy, 20,000-cycle window, channel bench (one channel, four dies) | 80% | 85.3% | `chan_dq_busy_dc` |
| DMA: delivery to host memory, fixed 100-cycle memory latency (unit bench) | 26 B per cycle (whole block) | 60.00 B per cycle | `dma_tput_dc` |
| DMA: program fetch from host memory, same conditions (unit bench) | 24 B per cycle (whole block) | 55.45 B per cycle | `dma_tput_prog_dc` |

The four acceptance measurements of the requirements at the top level (26 B per cycle of
two-plane cache reads across 32 dies, 80% DQ busy on every channel with random 4 KiB
reads, the codec latency inside the block, 24 B per cycle of sequential two-plane
programs) are the tests `top_acc_read_dc`, `top_acc_dq_dc`, `top_acc_codec_dc` and
`top_acc_prog_dc` of `dv/tests_long.txt`: they have not been run to a verdict, so no
top-level figure is claimed. The DQ-busy and DMA figures above are unit-level.

## Known issues

Failing tests (they run in `make test`, are listed in `dv/known_issues.txt` and do not
fail the target):

* `top_random_s1_boot`, `top_random_s2_boot`: the die scheduler deadlocks under random
  traffic. A read issued with the cache flag because a later read of its die is queued
  without slots lets the die offer only that follower; a two-plane program then waits at
  the head of the in-order reservation port for quota held by a ready program of the same
  die, so no read can reserve and nothing is issued again. A second deadlock of the same
  shape: a program reserves quota while it depends, through a die-wide operation, on a
  read without slots. A first fix of the cache rule cleared one seed and was withdrawn
  because it broke a suspend test.

Not run or not measured:

* The datacenter top-level tests of `dv/tests_long.txt` (random traffic, reset under
  traffic, abort, retry, erased, raw, register, small-transfer and invalid-descriptor
  tests, and the four acceptance measurements): the datacenter top model is too slow in
  Verilator for CI (about a hundred core cycles per second). They have not been run to a
  verdict. Their boot counterparts run in `make test`.
* No synthesis, timing or layout run: the 400 MHz and 500 MHz clocks are design targets
  only.

Weaknesses found by the tests, by review or by reasoning, not fixed:

* Channel: the NAND die model's FAILC for cache programs differs from ONFI (it reports the
  previous page in FAIL and clears FAILC after 10h); no test injects a failure into a cache
  chain.
* Channel: holes in a program's sector mask are sent as FFh bytes (the opcode table has no
  change-write-column entry), A(t) bytes of bus time per hole; a cache program with no next
  program polls status until ARDY; two-plane cache chains showed no overlap in one
  datacenter bench run.
* Scheduler: a read cut by a channel reset after some of its sectors landed is issued again
  on the same slot chain, whose slots the DMA may already have freed (possible wrong data);
  the slots of a read that times out before its data comes out are never freed; retry
  requests are taken one at a time.
* Scheduler: the random top-level hangs depend on the random initial state of unreset
  registers, so a passing random run alone does not prove a fix. The scheduler bench does
  not model a retry re-read that sits in the scheduler's output register at a timeout (seen
  only at high timeout and retry rates, outside the list).
* Recovery engine: a delivery still in its output FIFO when DRAINED arrives can reach the
  DMA after the completion; clearing the retry feature address in the middle of a retry
  leaves the completion waiting; a read's late OP_DONE can mark the next retry attempt's
  data out too early. It has no unit bench of its own (it runs inside the top-level tests).
* DMA: an abort that arrives while a program still waits for its slots is not seen by the
  DMA, which fetches the program normally.
* Codec: a sector found uncorrectable after some of its words were written back (root count)
  leaves its slot partly corrected; it is not delivered. The lane's two words of read-ahead
  keep full rate in the codec bench; its rate under full top-level buffer contention is not
  measured.
* Top-level environment: the reference model predicts a sector with t+1 errors only as
  uncorrectable; abort coverage reaches only the queued point; the firmware model does not
  restart a stopped ring.
* Style: payload registers (about 100 always_ff blocks outside rtl/common) have no reset by
  design, control state is reset; the AXI bridge's W and R asynchronous FIFOs keep their
  9,232 and 8,320 bits (datacenter) in the two-clock RAM wrapper, which this flow keeps in
  flops (the ASAP7 platform has no dual-clock RAM; an integrator maps the wrapper to a
  dual-clock macro of their library); idn_sched_sel and idn_dma_sgl have no assertions, and
  valid outputs outside the front end, register and AXI units were not reviewed for
  stability assertions; three files are above 600 lines (idn_pkg, idn_top, idn_rec); the
  buffer manager and the sequencer have their own round-robin arbiters instead of the
  common one.
* Elaboration: the Yosys check let a temporary double driver pass during development
  (Verilator and slang caught it); it is not a complete multiple-driver check on its own.

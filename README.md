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
make -j4 lint elab test
```

* `make lint`: Verilator `-Wall` and slang on every lint harness in `lint/tops.txt` in both
  configurations and on both shipped tops; Verible format check.
* `make elab`: Yosys (`read_slang`) on the same tops: no latch, no combinational loop, no
  undriven or multiply driven net.
* `make test`: every test of `dv/tests.txt` under Verilator with assertions on; tests in
  `dv/known_issues.txt` run and are reported without failing the target. The boot top
  bench is built with `--coverage-user`: each boot top-level test writes its covergroup
  samples, and the run ends with a cover summary (`dv/scripts/cov_summary.sh`, merged with
  `verilator_coverage`: bins hit per cover point and the bins not hit); a passing boot
  top-level test without its data file fails the target.
* `make test-long`: the datacenter top-level tests of `dv/tests_long.txt` (the acceptance
  measurements, the long datacenter list), same runner.
* `make synth`: synthesis and slow-corner timing per run of `syn/runs.txt` with the stock
  OpenROAD flow (`$FLOW_HOME`, platform asap7); not run by CI.
* `make formal`: SymbiYosys proofs of the synchronous FIFO, the round-robin arbiter and the
  credit counter (not run by CI).
* `make vectors`: regenerates the fixed-seed BCH vectors in `dv/tests/cases` with the
  galois package.

CI time. `make -j4 lint elab test` runs the three targets side by side: the tests take JOBS
slots (default: all cores), lint and elaboration a quarter of JOBS each, each starting with
its longest runs. The test runner keeps one pool of JOBS slots for builds and tests, starts
the longest chain first (costs in `dv/scripts/costs.txt`; the datacenter top model and its
tests at normal priority, the rest at nice 10), compiles the Verilator run-time objects once
for all benches (`dv/scripts/objcache.sh`) and builds every bench at -O1. Measured in user
CPU seconds, one piece at a time, on this machine while it was shared with other builds: the
37 unit bench builds 971 s (1,587 with the previous runner), their tests 107 s (181), make
lint 281 s, the Yosys elaboration of the datacenter top 436 s (8.1 GB peak; check 263 s and
read_slang 153 s of it), the datacenter top build 1,441 to 1,459 s in three builds of this
version. `.ci/run` on a clean clone of this version with an empty HOME, alone on this
8-core machine: passed in 14.8 minutes wall-clock (target 20), 112 CPU-minutes (107 user, 5
system), so about an hour on two cores. An earlier rehearsal of this version's work, before
its last fixes, took 54.6 minutes while the datacenter acceptance tests and ten synthesis
runs shared the machine.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, Python 3
with galois and numpy.

## Status

Every unit of the block is written at final widths and wired into `idn_top`; both shipped
tops lint (Verilator `-Wall`, slang) and elaborate (Yosys) with no unit tied off. What runs:

* Unit benches, each written from the specification: common cells (with SymbiYosys proofs
  of the FIFO, arbiter and credit counter, and a two-clock RAM FIFO against the flop FIFO),
  codec lane, key equation solver, Chien search, the whole codec against galois vectors
  (root-count failures that must leave the slot as read, t switching with out-of-order
  solvers, dropped jobs of aborted reads), buffer manager, die scheduler (liveness assertion
  on every die-queue entry, a model of the real slot pool, reads ended by a channel reset
  after their data output), channel (sequencer and PHY adapter) with the NAND PHY and die
  models (cache read and cache program pipelines, change write column, a failure inside a
  cache program chain, aborts during data output), recovery engine (aborted reads, and reads
  timed out after their data output began, complete after every sector result), AXI
  master, front end and DMA (release queue, unstop in the cycle of a fetch).
* The top-level class-based environment (AXI memory model and protocol checker, APB agent,
  firmware model, NAND models per channel, reference model with its own BCH codec,
  scoreboard, unit probe) runs end to end against `idn_top` in both configurations. Boot
  runs every top-level test in `make test`; datacenter runs smoke, ecc at t = 4, 17, 40 and
  72, status failures, AXI write error, abort, retry, reset under traffic, register reset
  values and one random seed from two initial states in `make test`, and the rest in
  `make test-long`. `doc/testplan_top.rst` lists every top-level test with what it
  exercises.
* Random top-level tests run from two random initial states (`+verilator+seed+` on the
  test's line). Boot: six seeds with back-pressure and bit errors (some sectors at t+1), and
  four (`top_random_f1_boot` .. `top_random_f4_boot`) that add program and erase status
  failures, die timeouts with the channel reset, and aborts by tag (`+sfail_pm`, `+tmo_pm`,
  `+abort_pm`). Datacenter: `top_random_s1_dc` in `make test`; `s2` (two initial states),
  `s3`, `s4`, `s5` and the fault seeds `f1`, `f2` in `make test-long`.
* `make test-long` on this version: of its 33 datacenter tests (run with `bash
  dv/scripts/run_tests.sh dv/tests_long.txt`), 28 passed, among them `top_abort_mid_dc`,
  `top_fe_dc`, `top_host_dc`, `top_raw_dc`, `top_cache_fail_dc`, `top_wrr_dc` and the
  random seeds `s2` (two initial states), `s3` and `s4`; the fault seeds
  `top_random_f1_dc` and `top_random_f2_dc` passed in a separate run of those lines. Four
  figure tests fail and are listed below (`top_acc_read_dc`, `top_acc_dq_dc`,
  `top_acc_prog_dc`, `top_codec_tput_dc`); `top_random_s5_dc` failed on a testbench error
  (the reference model refused a t+1 injection into a last lane beat that earlier
  injections into the same sector had filled): the model now falls back to the whole
  codeword, and `top_random_s5_dc` passes with it (a separate run of the runner, with
  `top_smoke_dc`, `top_random_s1_dc`, `top_random_f1_dc` and the 43 boot top-level tests:
  all passed).
* `make test` on this version (`.ci/run` on a clean clone, empty HOME): 295 passed, 0
  failed; `sched_pool_quota_dc`, listed as a known issue, failed. An earlier rehearsal,
  before the front-end fix, the fault seeds and the reference-model fix, passed too (290
  passed; `top_wrr_boot`, then listed, failed).
* Cover summary of `make test` (boot top-level tests, `dv/scripts/cov_summary.sh`) in that
  `.ci/run`: 72 of 77 bins (93.5%) over the 43 boot top-level tests; not hit: DECERR on a
  read (a datacenter test), t = 17, 40 and 72 (outside the boot range) and a retry-enabled
  read that needs no retry.
* Planted faults (`dv/faults/`, deliberate test bugs applied to a copy, never to the
  product; `bash dv/faults/run_faults.sh`, not part of CI): a flipped bit of the encoder
  matrix (caught by `lane_dc_t4`), a flipped bit of the CRC fold matrix
  (`codec_vectors_boot`), the scheduler's same-block hold removed (`sched_rand_boot`) and
  the completions of reads dropped (`top_smoke_boot`, by its watchdog): caught when last
  run, on an earlier version; not run on this one. On copies made for this version: the
  recovery engine's cut status changed from RESET_ABORT to OK is caught by
  `top_random_f2_boot`; the scheduler bench's channel model with the old flush (DATA_DONE
  dropped) and the old retry RTL are caught by `sched_land_boot`.

Not done yet: placement and routing (make pnr), coverage closure, formal beyond the common
cells, mutation testing.

## Measured figures

Each figure names the test that measured it (cycles are core cycles at 400 MHz). Targets
are the requirements'. Top-level rows: datacenter top, `make test-long` (`bash
dv/scripts/run_tests.sh dv/tests_long.txt ...`) on this version.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| Top: two-plane 16 KiB cache reads on 32 dies, tR 4,000, 20 errors per sector, t = 40, 100-cycle AXI latency, four pages per die: steady window (middle half of the data) / whole run | >= 26 B per cycle | 21.89 / 20.04 B per cycle | `top_acc_read_dc` |
| Top: DQ busy on every channel, 20,000-cycle window, random 4 KiB reads one per die | >= 80% | 70.0% (every channel) | `top_acc_dq_dc` |
| Top: codec, last codeword beat to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 351 / 12 | `top_acc_codec_dc` |
| Top: sequential two-plane programs, tPROG 12,000, six pages per die, PROG_QUOTA 352, bytes taken from AXI: steady window / whole run | >= 24 B per cycle | 24.89 / 22.00 B per cycle | `top_acc_prog_dc` |
| Top: codec lane rate while a lane has work (worst lane), t = 40 with 20 errors, all channels reading | 64 bits per cycle per lane | 63.7 (delivered 53.4, printed, no target) | `top_codec_tput_dc` |
| Codec bench: last codeword beat into the lane to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 360 / 24 | `codec_latency_dc` |
| Codec bench: four lanes, back-to-back sectors, t = 40 with 20 errors | 64 bits per cycle per lane | 64.00 | `codec_tput_dc` |
| Codec bench boot: t = 8 with 8 errors / clean sector | (none) | 317 / 15 cycles | `codec_latency_boot` |
| Codec bench boot: one lane, t = 8 with 4 errors | 16 bits per cycle | 16.00 | `codec_tput_boot` |
| Key equation solver, one sector at t = 72 / t = 40 | at most 2 cycles per iteration | 145 / 81 cycles | `kes_dc` |
| Channel bench: DQ busy, 20,000-cycle window (one channel, four dies) | 80% | 85.3% | `chan_dq_busy_dc` |
| Channel bench: two-plane cache program chain, per page (data input 8,834, tPROG 11,020) | close to max of the two | 11,070.0 cycles | `chan_cache_prog_pipe_dc` |
| Channel bench: two-plane cache read chain, per page (data output 8,832, tR 11,020) | close to max of the two | 11,020.5 cycles | `chan_cache_read_pipe_dc` |
| DMA bench: delivery to host memory, fixed 100-cycle memory latency | 26 B per cycle (whole block) | 60.00 B per cycle | `dma_tput_dc` |
| DMA bench: program fetch from host memory, same conditions | 24 B per cycle (whole block) | 55.45 B per cycle | `dma_tput_prog_dc` |
| Top: outstanding AXI transfers on distinct IDs, reads / writes | 32 / 16 | 32 / 16 | `top_host_dc`, `top_host_boot` |

The unit-bench rows are from `make test` of earlier versions of the same benches, not
measured again on this version unless the `.ci/run` rehearsal above ran them (it runs every
line of `dv/tests.txt`, and each test checks its own figure). The top-level codec latency
counts from the decode job (the last codeword beat has landed) to the sector result, less the
lane's streaming time of the codeword.

Simulation speed of the datacenter top bench (runner's build and CPU times): the bench builds
in 1,441 to 1,459 CPU seconds (639 to 878 s wall on this machine while it ran other work; 328
s alone in an earlier measurement; target 15 minutes); `top_random_s1_dc` simulated 152,253
core cycles in 140 CPU seconds (1,088 per second) when last measured alone, and `top_smoke_dc`
1,327 per second (target 1,000).

## Synthesis

`make synth` (stock OpenROAD flow on ASAP7, Yosys with the slang front end, OpenSTA at the
slow corner WC on the synthesized netlist, ideal clocks, no wire load; clk_core 2,500 ps,
clk_host 2,000 ps). The boot top and the datacenter lane are mapped module by module (the
flow's hierarchical synthesis; ABC's area script, still against the clock period), because
flattened they went past 100 minutes and 8 GB in ABC. RTL: "this" is this version; "start"
is the RTL at the start of this version's work (the buffer manager, lane and Chien engine
files have not changed since; the shared package has, by one result encoding).

| Run | RTL | Cells | Macros | Area (um^2) | WNS (ps) | Worst path |
|-----|-----|------:|-------:|-----:|----:|------------|
| boot | this | 443,534 | 21 | 62,528 | +283.5 | `u_sched/g_die[3].u_die/ent_q[328] -> u_sched/g_die[3].u_die/res_e0_q[3]` (56 cells) |
| dc_regs | this | 14,859 | 0 | 1,983 | +933.7 | `cpl_ev_valid_i -> u_irq.cmd_cnt_o[63]` |
| dc_apb_bridge | this | 1,048 | 0 | 181 | +1198.6 | `state_q[3] -> apb_rsp_o[13]` |
| dc_axi_master | this | 32,132 | 0 | 4,581 | +510.9 | `axi_rsp_i[521] -> rd_req_ready_o[1]` |
| dc_axi_bridge | this | 95,104 | 0 | 13,987 | +954.7 | `m_axi_rsp_i[530] -> u_unit.u_w.g_ram.u_ram.rd_data_o[100]` |
| dc_fe | this | 43,337 | 30 | 11,827 | +94.9 | `ring_regs_i[167] -> cpl_req_ready_o` |
| dc_dma | this | 51,275 | 0 | 7,117 | +830.4 | `u_unit.u_dlv.u_iss.cur_o[0] -> sgl_tag_o[2]` |
| dc_sched | this | did not finish | | | | stopped after 69 min in the flow's ABC mapping of the flattened unit; Yosys coarse synthesis, which had not finished in 67 minutes before this version's CAM rewrite, now passes |
| dc_rec | this | 13,765 | 8 | 4,004 | +712.1 | `sec_res_valid_i -> dma_ev_ready_o` |
| dc_chan | this | 53,994 | 0 | 7,622 | +577.4 | `ctl_i[810] -> u_unit.u_seq.rel_q[6]` |
| dc_buf | start | 176,782 | 480 | 186,619 | +247.2 | `req_i[3700] -> req_ready_o[13]` |
| dc_kes | this | 121,662 | 0 | 15,205 | +1374.9 | `u_unit.hp_q -> u_unit.acc_b_q[10]` |
| dc_chien | start | 157,794 | 0 | 24,787 | +1054.3 | `u_unit.nblk_q[0] -> loc_ready_o` |
| dc_corr | this | 134,162 | 36 | 26,800 | +453.4 | `kill_i[88] -> u_unit.g_fold[2].u_q.u_wq.g_ram.rd_ptr_q[1]` |
| dc_lane | start | 209,574 | 0 | 30,766 | +1089.0 | `syn_ready_i -> u_unit/u_enc/_7180_` |

The boot top meets 400 MHz with 283.5 ps to spare. It missed by 669 ps in the die scheduler
while a take of one die's offer (the builder's round-robin choice, fed by the read reservation
choice and the channel share) updated another die's entries and block CAM in the same cycle;
the take pulses are now registered in the die engines and act one cycle later (scheduler
chapter, Structure). The worst path is now one die's reservation choice through the
reservation unit into that die's record of the reserved entries. The datacenter scheduler,
mapped module by module, missed by 1011.6 ps on the previous RTL (860,005 cells, area 102,226,
`g_die[7].u_die/ent_q[827] -> g_die[31].u_die/u_cam/dep_o[38]`, 78 cells, 100 minutes); its
run on this RTL did not finish before the end of this work.

## Known issues

Failing tests (listed in `dv/known_issues.txt`; they run and are reported, and do not fail
the target):

* `sched_pool_quota_dc`: the liveness assertion fires at cycle 104,000: a queued entry of die 17 waited more than the bench's bound of 100,000 cycles; it is a long wait, not a stall: with the program quota at one two-plane page shared by 32 dies, the bench's pool report shows program reservations granted at a steady rate throughout (104 in 100,000 cycles, about one per 960, with about 355 of 384 slots free), and programs reserve in command order, so an entry behind about a hundred programs waits longer than the bound; the bound is not yet derived from the configuration.
* `sched_pool_tmo_dc`: a retry re-read runs on the chain of an earlier attempt: the set-features operation of a retry attempt that was re-issued after a channel reset (its re-read was cut, its chain kept) timed out itself; the sequence then ends the attempt without releasing or forgetting that chain, and the next attempt of the die (another tag) skips its reservation and reads on the old chain with its own sector count; the same check fails on the previous RTL with +seed=2, so the defect is in the retry sequence, not in the take timing.
* `top_acc_read_dc`: two-plane cache reads across 32 dies deliver 21.89 bytes per cycle in the steady window (middle half of the data) and 20.04 over the whole run, against the specification's 26; one RTL attempt made (the channel share of read reservations: 16.99 before over the whole run); the remaining bottleneck is not yet measured at the top (suspects: a die's first command waiting behind another die's data output on the bus, and reservations).
* `top_acc_dq_dc`: random 4 KiB reads, one outstanding per die, keep every channel's DQ bus 70.0% busy against the specification's 80%: a new read's first command waits for any data output already on the bus (the bus engine runs one job at a time; up to a 4 KiB data output, about 1,160 cycles), on top of the completion, interrupt, doorbell and fetch round trip; no RTL attempt yet.
* `top_acc_prog_dc`: sequential two-plane programs (six pages per die, program quota 352) take 24.89 bytes per cycle from AXI in the steady window, meeting the specification's 24, but 22.00 over the whole run (first doorbell to last completion): programs reserve in command order, which the ring fetch makes die 0 to 3 (channel 0) first and channel 7 last, so at the start channel 0 holds four reserved pages while channel 7 waits (its first data input starts at cycle 19,201, channel 1's at 2,689), and channels 6 and 7 stay about three pages behind to the end; the run then ends 43,000 cycles after the last AXI read (the backlog's data inputs and the last tPROG). Program slots now free as their data is read out for the die (23.21 / 20.93 before); three scheduler attempts were not adopted: one program offered per die and reservations round-robin over channels (scheduler bench only), and one program order FIFO per channel with the channels taking turns (every `sched_*` test and 42 of the 43 boot top-level tests passed; `top_random_f2_boot`, whose stimulus follows the block's timing, then injected no status failure and failed its own check; not measured at the datacenter top).
* `top_codec_tput_dc`: the worst lane streams 63.7 bits per cycle while it has work (t = 40, 20 errors, all channels reading; the codec bench reaches 64.00 back to back): a decode job that arrives while its lane streams the last units of the previous sector starts only after the buffer read latency.

Targets missed:

* The acceptance figures: read 21.89 B per cycle (steady) against 26, DQ busy 70.0% against
  80%, program 22.00 B per cycle over the whole run against 24 (24.89 in the steady
  window), and the codec lane rate inside the
  block 63.7 against 64 bits per cycle (tests above). One RTL attempt was made at the
  read figure (the channel share of read reservations: 16.99 to 20.04 B per cycle over the
  whole run); one at the program figure (program slots freed as their data is read out:
  23.21 / 20.93 to 24.89 / 22.00 B per cycle, adopted) and three in the scheduler, not
  adopted (known issues above); none yet at DQ busy, whose cause is measured (below).
* Boot synthesis misses 400 MHz by 669 ps (Synthesis, above).

Weaknesses found by the tests, by review or by reasoning, not fixed:

* Channel: a new operation's first command waits for any data output already on the channel
  bus (the bus engine runs one job at a time); with one read outstanding per die this wait
  (up to a whole 4 KiB data output, about 1,160 cycles) adds to every read's round trip and
  keeps DQ busy at 70%. Fixing it needs the bus engine to let command and address cycles in
  between two sectors of another die's data output.
* Scheduler: the channel share counts a channel's landed sectors from the decode-job
  handshakes and clears the count when a read's data output ends (DATA_DONE), a timeout or a
  reset; a read aborted during data output leaves its landings counted until then, and a
  retry reservation is not counted at all; both only make the share more permissive.
* Scheduler: a third retry request for a die waits at the port while that die's register is
  full, and requests behind it wait too. The chain release of a timed-out read assumes a
  read times out only in its busy phase, as the sequencer does today.
* Scheduler bench: with the program quota at one two-plane page shared by 32 dies, an entry
  waits behind every program queued before it (about 950 cycles per grant), longer than the
  bench's liveness bound of 100,000 cycles (`sched_pool_quota_dc`); the bound is not derived
  from the configuration.
* Recovery engine and DMA: if the retry feature address is enabled again before the
  scheduler takes a done request without restore, the scheduler restores and the completion
  does not wait for that restore (the fix belongs to the scheduler: run the restore exactly
  when the request asks for it). The unstop pulse that ends the DMA's stop state of an
  aborted idle tag is taken by the DMA before a fetch of the tag in its own or a later
  cycle; against an earlier fetch of the reused tag it is ordered by latency (the scheduler
  takes more than three cycles from a command to its fetch), checked by an assertion in the
  DMA. A read that times out after its data output began waits for all its sector results
  before it completes; the scheduler's chain release of a timed-out read still assumes that
  no data came out, which holds while the channel times out only busy phases.
* DMA and AXI master: with whole-page host buffers (one or two bursts per sector) the DMA's
  eight program-sector and eight delivery entries, not the master's ID pools, bound the
  outstanding transfers (12 reads and 12 writes with whole-page buffers in `top_host_dc`);
  the 32 reads and 16 writes are reached when the scatter lists cut sectors into several
  bursts. At 100 cycles of AXI latency this covers the throughput targets (DMA chapter); at
  several hundred cycles the eight sectors in flight per direction would limit them.
* Codec: a decode job that arrives while its lane streams the last units of the previous
  sector starts after the buffer read latency, a bubble of a few cycles (the lane rate inside
  the block is 63.7 against 64 bits per cycle); every corrected sector pays about two cycles
  per error word after the root count (the write-back waits for it).
* Register file: a program quota below one two-plane program is accepted and would stall
  programs; a quota above the buffer less one two-plane read is refused and flagged.
* Channel: after a change write column (85h) the data waits for both T_ADL and T_CCS; no
  channel test covers a cache chain whose transfer is longer than the array time.
* Descriptor: eight segments of at most 4 KiB hold 32 KiB, so in the datacenter
  configuration no raw command names a whole two-plane page (32 strides of at least
  1,088 bytes; 26 sectors at t = 72); firmware splits such a page into two commands.
* Top-level environment: the firmware model does not restart a stopped ring; decode jobs of
  different t are not checked to overlap in the codec (the probe does not record t); the
  t+1 test finds miscorrecting patterns only at t = 4; weighted round-robin shares over a
  long window are measured with every ring waiting on one die (`top_wrr_*`), not with rings
  spread over dies; the random fault seeds keep one die timeout open at a time and do not
  abort a command with an injected fault; the cover report covers the boot top-level tests
  only.
* Style: payload registers (about 100 always_ff blocks outside rtl/common) have no reset by
  design, control state is reset; the two-clock RAM wrapper's body is a flop array (no
  dual-clock macro exists in the platform), so the AXI bridge FIFOs stay in flops in the
  flow; idn_pkg and idn_top are above 600 lines (definitions and wiring); valid outputs
  outside rtl/fe, rtl/regs, rtl/axi, rtl/rec, rtl/dma, rtl/sched, rtl/buf, rtl/seq and
  rtl/phy were not reviewed for stability assertions.
* Synthesis: the memory limit of the flow is raised to 8,192 bits for the boot top and the
  lane (Yosys turns the lane's constant geometry table into a ROM) and to 16,384 for the AXI
  bridge (its asynchronous FIFOs in flops).
* Elaboration: the Yosys check let a temporary double driver pass during development
  (Verilator and slang caught it); it is not a complete multiple-driver check on its own.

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
CPU seconds, one piece at a time, on the previous version, on this machine while it was
shared with other builds: the 37 unit bench builds 971 s (1,587 with the previous runner),
their tests 107 s (181), make lint 281 s, the Yosys elaboration of the datacenter top 436 s
(8.1 GB peak; check 263 s and read_slang 153 s of it), the datacenter top build 1,441 to
1,459 s in three builds (1,521 to 1,615 s in the builds of this version). `.ci/run` on a
clean clone of this version with an empty HOME, alone on this 8-core machine: passed in 15.9
minutes wall-clock (target 20), about 119 CPU-minutes, so about an hour on two cores. An
earlier rehearsal of this version, while four datacenter simulations and two synthesis runs
shared the machine, passed in 22.5 minutes (116 CPU-minutes).

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, Python 3
with galois and numpy.

## Status

Every unit of the block is written at final widths and wired into `idn_top`; both shipped
tops lint (Verilator `-Wall`, slang) and elaborate (Yosys) with no unit tied off. What runs:

* Unit benches, each written from the specification: common cells (with SymbiYosys proofs
  of the FIFO, arbiter and credit counter, and a two-clock RAM FIFO against the flop FIFO),
  codec lane, key equation solver, Chien search, the whole codec against galois vectors
  (root-count failures that must leave the slot as read, t switching with out-of-order
  solvers, dropped jobs of aborted reads, jobs arriving while a lane streams the end of its
  previous sector), buffer manager, die scheduler (liveness assertion on every die-queue
  entry with a bound derived from the configuration, a model of the real slot pool, reads
  ended by a channel reset after their data output, retry requests of several dies at once,
  restores exactly when requested), channel (sequencer and PHY adapter) with the NAND PHY and
  die models (read starts of other dies between the sectors of a data output, with aborts and
  channel resets while an output is paused; cache read and cache program pipelines; change
  write column; program slots freed as their data leaves the buffer; a channel reset during
  a program's data input and while programs wait before their data input; a failure inside a
  cache program chain; aborts during data output), recovery engine (aborted reads, and reads
  timed out after their data output began, complete after every sector result), AXI master,
  front end and DMA (release queue, unstop in the cycle of a fetch).
* The top-level class-based environment (AXI memory model and protocol checker, APB agent,
  firmware model, NAND models per channel, reference model with its own BCH codec,
  scoreboard, unit probe) runs end to end against `idn_top` in both configurations. Boot
  runs every top-level test in `make test`; datacenter runs smoke, ecc at t = 4, 17, 40 and
  72, status failures, AXI write error, abort, retry, reset under traffic, register reset
  values and one random seed from two initial states in `make test`, and the rest in
  `make test-long`. `doc/testplan_top.rst` lists every top-level test with what it
  exercises; the directed tests of the scheduler and recovery rules are `top_retry_many_*`
  (reads on several dies retrying at once, three on one die), `top_retry_faddr_boot` (the
  retry feature address cleared and enabled again during a retry), `top_prog_reset_*` (a
  channel reset inside a program's data input) and `top_read_tmo_data_boot` (a die timeout
  while other reads of the channel are in data output and in the codec).
* Random top-level tests run from two random initial states (`+verilator+seed+` on the
  test's line). Boot: six seeds with back-pressure and bit errors (some sectors at t+1), and
  four (`top_random_f1_boot` .. `top_random_f4_boot`) that add program and erase status
  failures (at least one per run), die timeouts with the channel reset, and aborts by tag
  (`+sfail_pm`, `+tmo_pm`, `+abort_pm`). Datacenter: `top_random_s1_dc` in `make test`;
  `s2` (two initial states), `s3`, `s4`, `s5` and the fault seeds `f1`, `f2` in
  `make test-long`.
* `make test-long` (37 datacenter tests, `bash dv/scripts/run_tests.sh dv/tests_long.txt`)
  on this version before its last channel change (programs flushed before their data input
  have their chains walked and freed) and two test-only changes: 36 passed, among them the
  acceptance tests `top_acc_read_dc`, `top_acc_dq_dc` and `top_acc_codec_dc`, the random
  seeds `s2` (two initial states) to `s5`, the fault seeds `f1` and `f2`, and the new
  `top_retry_many_dc` and `top_prog_reset_dc`; `top_acc_prog_dc` failed (listed below).
  On the final RTL the datacenter tests that exercise channel resets were run again from one
  build of the datacenter top with the runner's seeds: `top_timeout_dc`,
  `top_timeout_susp_dc`, `top_random_f1_dc`, `top_random_f2_dc`, `top_prog_reset_dc`,
  `top_reset_traffic_dc` and `top_suspend_dc` passed; `top_codec_tput_dc`, now compared
  unrounded, failed at 63.95 (listed below).
* `make test` (`.ci/run` on a clean clone, empty HOME) on this version: 325 passed, 0
  failed; no test of `dv/known_issues.txt` runs in it (both listed tests are in
  `make test-long`).
* Cover summary of `make test` (boot top-level tests, `dv/scripts/cov_summary.sh`): 72 of 77
  bins (93.5%) over the 47 boot top-level tests; not hit: DECERR on a read (a datacenter
  test), t = 17, 40 and 72 (outside the boot range) and a retry-enabled read that needs no
  retry.
* Planted faults (`dv/faults/`, deliberate test bugs applied to a copy, never to the
  product; `bash dv/faults/run_faults.sh`, not part of CI): a flipped bit of the encoder
  matrix (caught by `lane_dc_t4`), a flipped bit of the CRC fold matrix
  (`codec_vectors_boot`), the scheduler's same-block hold removed (`sched_rand_boot`) and
  the completions of reads dropped (`top_smoke_boot`, by its watchdog): caught when last
  run, on an earlier version; not run on this one. On copies made for this version (each
  reverting one fix of it): the old timeout rule of the recovery engine
  (`rec_tmo_data_boot`, `rec_tmo_abort_boot`), no same-cycle unstop (`dma_unstop`), the old
  restore condition and the old retry port (`sched_rtdir_boot`), a program that never
  reserves (`sched_pool_quota_*`, by the liveness bound), a resumed output without its
  column change (`chan_bus_insert_dc`, `chan_bus_abort_dc`) and the old flush
  (`chan_reset_pend_*`) are caught.

Not done yet: placement and routing (make pnr), coverage closure, formal beyond the common
cells, mutation testing.

## Measured figures

Each figure names the test that measured it (cycles are core cycles at 400 MHz). Targets
are the requirements'. Top-level rows: datacenter top, `make test-long` (`bash
dv/scripts/run_tests.sh dv/tests_long.txt ...`) on this version before its last channel
change (programs flushed by a channel reset before their data input have their chains
walked and freed) and two test-only changes; `top_codec_tput_dc` again on the final RTL
(Status, above). Unit-bench rows: `make test` of this version (`.ci/run`), each test
checking its own figure.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| Top: two-plane 16 KiB cache reads on 32 dies, tR 4,000, 20 errors per sector, t = 40, 100-cycle AXI latency, four pages per die: steady window (middle half of the data) / whole run | >= 26 B per cycle | 28.03 / 26.28 B per cycle | `top_acc_read_dc` |
| Top: DQ busy on every channel, 20,000-cycle window, random 4 KiB reads one per die | >= 80% | 81.0% worst channel (81.0 to 82.9%) | `top_acc_dq_dc` |
| Top: codec, last codeword beat to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 350 / 11 | `top_acc_codec_dc` |
| Top: sequential two-plane programs, tPROG 12,000, six pages per die, PROG_QUOTA 352, bytes taken from AXI: steady window / whole run | >= 24 B per cycle | 27.53 / **23.68** B per cycle | `top_acc_prog_dc` |
| Top: codec lane rate while a lane has work (worst lane), t = 40 with 20 errors, all channels reading | 64 bits per cycle per lane | **63.95** (lanes 64.00, 64.00, 63.98, 63.95; delivered 57.2, printed, no target) | `top_codec_tput_dc` |
| Top: outstanding AXI transfers on distinct IDs, reads / writes | 32 / 16 | 32 / 16 | `top_host_dc`, `top_host_boot` |
| Codec bench: last codeword beat into the lane to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 360 / 24 | `codec_latency_dc` |
| Codec bench: four lanes, back-to-back sectors, t = 40 with 20 errors | 64 bits per cycle per lane | 64.00 on every lane | `codec_tput_dc` |
| Codec bench boot: t = 8 with 8 errors / clean sector | (none) | 317 / 15 cycles | `codec_latency_boot` |
| Codec bench boot: one lane, t = 8 with 4 errors | 16 bits per cycle | 16.00 | `codec_tput_boot` |
| Key equation solver, one sector at t = 72 / t = 40 | at most 2 cycles per iteration | 145 / 81 cycles | `kes_dc` |
| Channel bench: DQ busy, 20,000-cycle window (one channel, four dies, every die's next read queued) | 80% | 83.6% | `chan_dq_busy_dc` |
| Channel bench: two-plane cache program chain, per page (data input 8,834, tPROG 11,020) | close to max of the two | 11,070.0 cycles | `chan_cache_prog_pipe_dc` |
| Channel bench: two-plane cache read chain, per page (data output 8,832, tR 11,020) | close to max of the two | 11,026.0 cycles | `chan_cache_read_pipe_dc` |
| DMA bench: delivery to host memory, fixed 100-cycle memory latency | 26 B per cycle (whole block) | 60.00 B per cycle | `dma_tput_dc` |
| DMA bench: program fetch from host memory, same conditions | 24 B per cycle (whole block) | 55.45 B per cycle | `dma_tput_prog_dc` |

The top-level codec latency counts from the decode job (the last codeword beat has landed)
to the sector result, less the lane's streaming time of the codeword. The channel bench's DQ
busy fell from 84.8% with the read-start inserts: there every die's next read is already
queued, so an insert costs bus time and gains nothing.

Simulation speed of the datacenter top bench (runner's build and CPU times): the bench
builds in 1,521 to 1,615 CPU seconds in the runs of this version (619 to 1,008 s wall on this
machine while it ran other work; 328 s alone in an earlier measurement; target 15 minutes);
`top_random_s1_dc` simulated 152,253 core cycles in 140 CPU seconds (1,088 per second) when
last measured alone, and `top_smoke_dc` 1,327 per second (target 1,000).

## Synthesis

`make synth` (stock OpenROAD flow on ASAP7, Yosys with the slang front end, OpenSTA at the
slow corner WC on the synthesized netlist, ideal clocks, no wire load; clk_core 2,500 ps,
clk_host 2,000 ps). The boot top, the datacenter lane and the datacenter scheduler are
mapped module by module (the flow's hierarchical synthesis; the boot top and the lane with
ABC's area script, still against the clock period), because flattened they went past 100
minutes and 8 GB in ABC (the scheduler: past 69 minutes). RTL: "this" is this version;
"previous" is the previous version, whose files of that unit are the same; "earlier" is the
version before it (unit files unchanged since; the shared package changed by one result
encoding). Rows as in `syn/results.md`.

| Run | RTL | Cells | Macros | Area (um^2) | WNS (ps) | Worst path |
|-----|-----|------:|-------:|-----:|----:|------------|
| boot | this | 453,776 | 21 | 63,900 | +331.1 | `u_sched/g_die[3].u_die/ent_q[162] -> u_sched/g_die[1].u_die/res_e0_q[3]` (58 cells) |
| dc_regs | previous | 14,859 | 0 | 1,982 | +933.7 | `cpl_ev_valid_i -> u_irq.cmd_cnt_o[63]` (11 cells) |
| dc_apb_bridge | previous | 1,048 | 0 | 180 | +1198.6 | `state_q[3] -> apb_rsp_o[13]` (3 cells) |
| dc_axi_master | previous | 32,132 | 0 | 4,581 | +510.9 | `axi_rsp_i[521] -> rd_req_ready_o[1]` (13 cells) |
| dc_axi_bridge | previous | 95,104 | 0 | 13,987 | +954.7 | `m_axi_rsp_i[530] -> u_unit.u_w.g_ram.u_ram.rd_data_o[100]` (11 cells) |
| dc_fe | previous | 43,337 | 30 | 11,827 | +94.9 | `ring_regs_i[167] -> cpl_req_ready_o` (19 cells) |
| dc_dma | this | 51,206 | 0 | 7,110 | +825.6 | `prog_fetch_i[61] -> u_unit.u_prog.p_total_q[4]` (23 cells) |
| dc_sched | (right) | did not finish | | | | hierarchical run on this version's scheduler timing change (before its retry queues and room rule) stopped unfinished after at least 79 minutes in ABC mapping (63 of about 170 modules); previous RTL: 860,005 cells, 102,226 um^2, **-1011.6** ps, `g_die[7].u_die/ent_q[827] -> g_die[31].u_die/u_cam/dep_o[38]` (78 cells) |
| dc_rec | this | 17,320 | 8 | 4,461 | +706.7 | `ev_i[71] -> dma_ev_ready_o` (9 cells) |
| dc_chan | this | 56,809 | 0 | 7,992 | +484.0 | `ctl_i[810] -> u_unit.u_phy.phy_req_o[11]` (30 cells) |
| dc_buf | earlier | 176,782 | 480 | 186,618 | +247.2 | `req_i[3700] -> req_ready_o[13]` (14 cells) |
| dc_kes | previous | 121,662 | 0 | 15,205 | +1374.9 | `u_unit.hp_q -> u_unit.acc_b_q[10]` (23 cells) |
| dc_chien | earlier | 157,794 | 0 | 24,786 | +1054.3 | `u_unit.nblk_q[0] -> loc_ready_o` (12 cells) |
| dc_corr | previous | 134,162 | 36 | 26,800 | +453.4 | `kill_i[88] -> u_unit.g_fold[2].u_q.u_wq.g_ram.rd_ptr_q[1]` (20 cells) |
| dc_lane | this | 209,166 | 0 | 30,653 | +961.0 | `syn_ready_i -> u_unit/u_rd/u_word_fifo/g_flop.mem_q[2][453]` (22 cells) |

Every run that finished meets its clock. The boot top meets 400 MHz with 331.1 ps to spare: at the
start of this version it missed by 669 ps in the die scheduler, where a take of one die's
offer (the builder's round-robin choice, fed by the read reservation choice and the channel
share) updated another die's entries and block CAM in the same cycle; the take pulses are
now registered in the die engines and act one cycle later (scheduler chapter, Structure),
and the worst path is a die's reservation choice into a die's record of its reserved
entries. The datacenter scheduler missed by 1011.6 ps on the previous RTL in the same kind
of cross-die path; its run on this RTL did not finish, so its timing at 400 MHz is not known.

## Known issues

Failing tests (listed in `dv/known_issues.txt`; they run and are reported, and do not fail
the target):

* `top_acc_prog_dc`: sequential two-plane programs (six pages per die, program quota 352) take 27.53 bytes per cycle from AXI in the steady window (target 24 met) but 23.68 over the whole run, from the first doorbell to the last completion, which includes the ramp-up (programs reserve in command order, channel 0 first, channel 7 last) and the drain (the last data inputs and tPROG after the last AXI read); two RTL attempts made (program slots freed as their data leaves the buffer: 23.21 / 20.93 to 24.89 / 22.00; operations offered to a channel only for a die whose sequencer context has room: 27.53 / 23.68).
* `top_codec_tput_dc`: the worst lane streams 63.95 bits per cycle while it has work, against the specification's 64 (t = 40, 20 errors, all channels reading; lanes 0 and 1 reach 64.00, the codec bench 64.00 back to back): lane 3 loses 49 of 63,253 cycles to job switches, when a job reaches it within three cycles of the end of its previous sector (the buffer read latency) because no lane had an empty stream or a read side ahead; one RTL attempt made (lane choice by stream state and a word FIFO that passes a response through when empty: 63.7 before); the test compares unrounded.

Targets missed:

* Sequential two-plane programs over the whole run (first doorbell to last completion):
  23.68 B per cycle against 24 (`top_acc_prog_dc`; its steady window takes 27.53). Two RTL
  attempts were made and adopted: program slots freed as their data leaves the buffer
  (23.21 / 20.93 to 24.89 / 22.00 B per cycle, steady / whole run), and operations offered to
  a channel only for a die whose sequencer context has room (to 27.53 / 23.68); three
  scheduler attempts at the program reservation order were tried and not adopted (one program
  offered per die; reservations round-robin over channels; one program order FIFO per
  channel, channels taking turns: this one made `top_random_f2_boot` inject no status
  failure, a stimulus weakness since fixed, and was never measured at the datacenter top).
* The codec lane rate inside the block: 63.95 bits per cycle on the worst lane against 64
  (`top_codec_tput_dc`, compared unrounded); one RTL attempt made (lane choice by stream
  state, pass-through word FIFO: 63.7 before, with a probe that also counted the cycle after
  each run-out, since fixed).
* The datacenter scheduler's synthesis on this RTL did not finish (Synthesis, above); on the
  previous RTL it missed 400 MHz by 1011.6 ps in the same kind of cross-die path that the
  registered take pulses now cut in the boot top.

Weaknesses found by the tests, by review or by reasoning, not fixed:

* Scheduler: the channel share counts a channel's landed sectors from the decode-job
  handshakes and clears the count when a read's data output ends (DATA_DONE), a timeout or a
  reset; a read aborted during data output leaves its landings counted until then, and a
  retry reservation is not counted at all; both only make the share more permissive.
* Scheduler: the chain release of a timed-out read assumes a read times out only in its
  busy phase, as the sequencer does today; the assumption is asserted (a read's DATA_DONE
  and its own TIMEOUT never both come before RESET_DONE). The recovery engine no longer
  relies on it (a read timed out after its data output began waits for its sector results).
* Scheduler: the die of a retry request is read when the port takes it; a done request
  without restore reaches the port a few cycles after the recovery engine decides, long
  before its tag can come back in a new command, so the two are ordered by latency only
  (scheduler chapter). The unstop pulse of an aborted idle tag is ordered against a fetch of
  the reused tag taken before it by latency too; the DMA takes an unstop before any fetch of
  the tag in its own or a later cycle and asserts the order.
* Scheduler: registering the take pulses changed the random trajectories of the scheduler
  bench (on that change alone, `sched_all_dc` took 56,174 cycles against 51,839 on seed 1 and
  61,466 against 55,167 on seed 2; a variant ranged from 8% below to 22% above); a one-cycle
  change moves every later choice, so the bench does not show whether the change costs more
  than its cycle. The top-level acceptance tests measured after it (above) show no loss.
* Scheduler area: mapped module by module, the datacenter scheduler is 860,005 cells (102,226
  um^2) on the previous RTL, most of it the 32 die engines' entry arrays, CAMs and matrices.
* Channel: the bus engine inserts only read starts between the sectors of a data output
  (one per sector boundary, with at least two sectors left); status polls and other starts
  wait for the output to end.
* DMA and AXI master: with whole-page host buffers (one or two bursts per sector) the DMA's
  eight program-sector and eight delivery entries, not the master's ID pools, bound the
  outstanding transfers (12 reads and 12 writes with whole-page buffers in `top_host_dc`);
  the 32 reads and 16 writes are reached when the scatter lists cut sectors into several
  bursts. At 100 cycles of AXI latency this covers the throughput targets (DMA chapter); at
  several hundred cycles the eight sectors in flight per direction would limit them.
* Codec: a decode job that reaches a lane within three cycles of the end of its previous
  sector, when no lane had an empty stream or a read side ahead, starts after the buffer read
  latency (the lane-rate miss above); every corrected sector pays about two cycles per error
  word after the root count (the write-back waits for it).
* Register file: a program quota below one two-plane program is accepted and would stall
  programs; a quota above the buffer less one two-plane read is refused and flagged.
* Channel: after a change write column (85h) the data waits for both T_ADL and T_CCS; no
  channel test covers a cache chain whose transfer is longer than the array time. The test
  of a program flushed while its start job waits for the bus (`chan_reset_pend_*`) finds that
  cycle by trying successive issue times; a timing change makes it report that it found
  none, not pass.
* Descriptor: eight segments of at most 4 KiB hold 32 KiB, so in the datacenter
  configuration no raw command names a whole two-plane page (32 strides of at least
  1,088 bytes; 26 sectors at t = 72); firmware splits such a page into two commands.
* Top-level environment: the firmware model does not restart a stopped ring; decode jobs of
  different t are not checked to overlap in the codec (the probe does not record t); the
  t+1 test finds miscorrecting patterns only at t = 4; weighted round-robin shares over a
  long window are measured with every ring waiting on one die (`top_wrr_*`), not with rings
  spread over dies; the random fault seeds keep one die timeout open at a time and do not
  abort a command with an injected fault; no top-level test times a read out during its
  data output (the sequencer cannot), so that rule runs in the recovery-engine bench only;
  the cover report covers the boot top-level tests only.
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

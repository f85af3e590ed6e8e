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
  `dv/known_issues.txt` run and are reported without failing the target.
* `make test-long`: the datacenter top-level tests of `dv/tests_long.txt` (the acceptance
  measurements, the long datacenter list), same runner.
* `make synth`: synthesis and slow-corner timing per run of `syn/runs.txt` with the stock
  OpenROAD flow (`$FLOW_HOME`, platform asap7); not run by CI.
* `make formal`: SymbiYosys proofs of the synchronous FIFO, the round-robin arbiter and the
  credit counter (not run by CI).
* `make vectors`: regenerates the fixed-seed BCH vectors in `dv/tests/cases` with the
  galois package.

CI time (`.ci/run` on a clean clone with an empty HOME, this 8-core machine): 25.8 minutes
with other builds running beside it (30.4 minutes for the earlier, sequential form of the
test command); the runner's CPU times add up to about 88 minutes of builds and 36 minutes of
tests, so a two-core machine needs roughly an hour and a half. The aim is 20 minutes on
eight cores: not met.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, Python 3
with galois and numpy.

## Status

Every unit of the block is written at final widths and wired into `idn_top`; both shipped
tops lint (Verilator `-Wall`, slang) and elaborate (Yosys) with no unit tied off. What runs:

* Unit benches, each written from the specification: common cells (with SymbiYosys proofs
  of the FIFO, arbiter and credit counter, and a two-clock RAM FIFO against the flop FIFO),
  codec lane, key equation solver, Chien search, the whole codec against galois vectors
  (including root-count failures that must leave the slot as read, and t switching with
  out-of-order solvers), buffer manager, die scheduler (with a liveness assertion on every
  die-queue entry and a model of the real slot pool), channel (sequencer and PHY adapter)
  with the NAND PHY and die models (cache read and cache program pipelines, change write
  column, a failure inside a cache program chain), recovery engine, AXI master, front end
  and DMA.
* The top-level class-based environment (AXI memory model and protocol checker, APB agent,
  firmware model, NAND models per channel, reference model with its own BCH codec,
  scoreboard, unit probe) runs end to end against `idn_top` in both configurations. Boot
  runs every top-level test in `make test`; datacenter runs smoke, ecc at t = 4, 17, 40 and
  72, status failures, AXI write error, abort, retry, reset under traffic and one random
  seed from two initial states in `make test`, and the rest in `make test-long`.
* `make test-long` was run on this version: of its 28 datacenter tests, 20 passed, 7 failed
  (the four acceptance tests, `top_abort_mid_dc`, `top_fe_dc`, `top_host_dc`; all listed
  below), and `top_raw_dc` had printed nothing after 15 minutes when the run was left; it has
  no verdict (listed in `dv/known_issues.txt`).
* The random top-level tests run from two random initial states (`+verilator+seed+` on the
  test's line); boot has six random seeds, with back-pressure, bit errors, status failures,
  timeouts and aborts.
* Planted faults (`dv/faults/`, deliberate test bugs applied to a copy, never to the
  product; `bash dv/faults/run_faults.sh`, not part of CI): a flipped bit of the encoder
  matrix (caught by `lane_dc_t4`), a flipped bit of the CRC fold matrix
  (`codec_vectors_boot`), the scheduler's same-block hold removed (`sched_rand_boot`) and
  the completions of reads dropped (`top_smoke_boot`, by its watchdog): each was caught
  when last run, before the changes of this version; not run on this version.
* `make synth` (stock OpenROAD flow on ASAP7, slang front end, OpenSTA at the slow corner
  on the synthesized netlist, ideal clocks, no wire load): the table below. It has not run
  to completion: five of its fifteen runs did not finish in the time they were given.

Not done yet: placement and routing (make pnr), coverage closure (covergroups are sampled
in the top-level tests, no report), formal beyond the common cells, mutation testing.

## Measured figures

Each figure names the test that measured it (cycles are core cycles at 400 MHz). Targets
are the requirements'. `make test` runs the unit-level tests; the top-level acceptance
tests run in `make test-long`.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| Top: two-plane 16 KiB cache reads on 32 dies, tR 4,000, 20 errors per sector, t = 40, 100-cycle AXI latency, four pages per die: whole run / steady window | >= 26 B per cycle | 16.99 / 19.06 B per cycle | `top_acc_read_dc` |
| Top: DQ busy on every channel, 20,000-cycle window, random 4 KiB reads one per die | >= 80% | 70.0% (worst channel; every channel 70.0%) | `top_acc_dq_dc` |
| Top: codec, last codeword beat to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 351 / 12 | `top_acc_codec_dc` |
| Top: sequential two-plane programs, tPROG 12,000, three pages per die, bytes taken from AXI | >= 24 B per cycle | 12.29 B per cycle | `top_acc_prog_dc` |
| Top: codec rate inside the block, t = 40 with 20 errors, all channels reading | 64 bits per cycle per lane | 37.3 | `top_codec_tput_dc` |
| Codec bench: last codeword beat into the lane to sector result, t = 72 with 72 errors | <= 400 cycles | 360 | `codec_latency_dc` |
| Codec bench: same, clean sector | <= 24 cycles | 24 | `codec_latency_dc` |
| Codec bench: four lanes, back-to-back sectors, t = 40 with 20 errors | 64 bits per cycle per lane | 64.00 | `codec_tput_dc` |
| Codec bench boot: t = 8 with 8 errors / clean sector | (none) | 317 / 15 cycles | `codec_latency_boot` |
| Codec bench boot: one lane, t = 8 with 4 errors | 16 bits per cycle | 16.00 | `codec_tput_boot` |
| Key equation solver, one sector at t = 72 / t = 40 | at most 2 cycles per iteration | 145 / 81 cycles | `kes_dc` |
| Channel bench: DQ busy, 20,000-cycle window (one channel, four dies) | 80% | 85.3% | `chan_dq_busy_dc` |
| Channel bench: two-plane cache program chain, per page (data input 8,834, tPROG 11,020) | close to max of the two | 11,064.8 cycles | `chan_cache_prog_pipe_dc` |
| Channel bench: two-plane cache read chain, per page (data output 8,832, tR 11,020) | close to max of the two | 11,020.5 cycles | `chan_cache_read_pipe_dc` |
| DMA bench: delivery to host memory, fixed 100-cycle memory latency | 26 B per cycle (whole block) | 60.00 B per cycle | `dma_tput_dc` |
| DMA bench: program fetch from host memory, same conditions | 24 B per cycle (whole block) | 55.45 B per cycle | `dma_tput_prog_dc` |

The top-level rows were measured with `make test-long`'s runner on the datacenter top
(`bash dv/scripts/run_tests.sh` on those lines of `dv/tests_long.txt`). The top-level codec
latency counts from the decode job (the last codeword beat has landed) to the sector
result, less the lane's streaming time of the codeword.

Simulation speed of the datacenter top bench (`dv/scripts/run_tests.sh`, Verilator 5.052,
C++ at -O1), from the runner's own build and CPU times in a `.ci/run` on this 8-core
machine: the bench builds in 654 s beside the other builds (328 s alone; target 15
minutes); `top_random_s1_dc`, random commands over all 32 dies, simulates 152,253 core
cycles in 140 CPU seconds, 1,088 core cycles per second, and `top_smoke_dc` 63,698 in 48 s,
1,327 per second (target 1,000). -O2 builds in 605 s alone and runs slower.

Build of the datacenter scheduler bench (`tb_idn_sched`, the runner's command, build jobs 2,
on this machine while it ran other builds, load average about 45): before the
rewrite of the block CAM and entry updates as per-row logic, 795 CPU seconds (599 user, 196
system; Verilator conversion 69 CPU s, 87.5 MB of C++); after it, 416 CPU seconds in the
runner (Verilator conversion 58.5 CPU s, 70.6 MB of C++). The load inflates the system time
of both runs, so the figures compare only roughly (a second build after it, with the bench's
reset-landing checks added, took 521 CPU seconds under a similar load). Yosys coarse
synthesis (`synth -flatten -run :fine`) of one die engine alone: 16.6 s and 179 MB before,
7.7 s and 84 MB after; the elaboration check of `make elab` (`proc`, `flatten`, `opt_clean`,
`check`) on the datacenter scheduler harness: 194 CPU s and 3.8 GB before, 66 CPU s and
1.5 GB after. `make synth`'s `dc_sched` run (`NUM_CORES=1 bash syn/synth.sh`, same busy
machine) on this RTL passed Yosys coarse synthesis, which had not finished in 67 minutes
before, within 12 minutes of its start and reached the flow's ABC mapping after 17 minutes;
it was stopped there for lack of time, so it has no cell count and no slack.

Synthesis (`make synth`, slow corner WC, clk_core 2,500 ps, clk_host 2,000 ps; run on the
RTL at the start of this version's work, before the code-quality splits and the fixes of
the scheduler, recovery engine, DMA and correction unit; a busy shared machine):

| Run | Cells | Area (um^2) | WNS (ps) | Worst path |
|-----|------:|-----:|----:|------------|
| boot | did not finish | | | stopped after 131 min, 107 of them in the flow's ABC mapping |
| dc_regs | 14,780 | 1,974 | +886.6 | `cpl_ev_i[1] -> cmd_cnt_q[125]$_DFFE_PN0P_` |
| dc_apb_bridge | 1,048 | 181 | +1198.6 | `state_q[3]$_DFF_PN0_ -> apb_rsp_o[13]` |
| dc_axi_master | 32,172 | 4,584 | +473.6 | `axi_rsp_i[531] -> axi_req_o[75]` |
| dc_axi_bridge | 104,025 | 14,148 | +982.0 | `u_unit.u_w.rd_bin_q[0]$_DFF_PN0_ -> m_axi_req_o[110]` |
| dc_fe | 43,796 | 11,827 | +125.7 | `ring_regs_i[18] -> cpl_req_ready_o` |
| dc_dma | 49,151 | 6,840 | +825.5 | `prog_fetch_i[61] -> u_unit.u_prog.p_total_q[16]$_DFFE_PP_` |
| dc_sched | did not finish | | | stopped after 67 min, still in Yosys coarse synthesis |
| dc_rec | 9,780 | 3,559 | +687.3 | `ev_i[66] -> ev_ready_o` |
| dc_chan | 51,722 | 7,311 | +575.0 | `ctl_i[794] -> u_unit.u_seq.u_walk.col_q[15]$_SDFFE_PP0P_` |
| dc_buf | did not finish | | | stopped after 12 min, in the flow's ABC mapping |
| dc_kes | 117,872 | 14,713 | +1313.7 | `u_unit.hp_q$_DFFE_PN0P_ -> u_unit.acc_b_q[6]$_SDFFE_PP0P_` |
| dc_chien | did not finish | | | stopped after 15 min, in the flow's ABC mapping |
| dc_corr | 105,956 | 14,959 | +674.2 | `done_valid_i[1] -> done_ready_o[1]` |
| dc_lane | did not finish | | | stopped after 68 min, in the flow's ABC mapping |

## Known issues

Failing tests (listed in `dv/known_issues.txt`; they run and are reported, and do not fail
the target):

* `top_abort_mid_boot`: an abort during data out leaves the read's reserved slots unfreed (the recovery engine frees a slot only when a sector result arrives), so a later full-page read can never reserve and the block stops.
* `top_host_boot`: at most 9 AXI writes were seen outstanding against the specification's 16; the cause (one boot lane limiting the sector rate, or a limit in the DMA) is not found.
* `sched_pool_quota_dc`: the liveness assertion fires: with the program quota at one two-plane page shared by 32 dies, a queued entry waited more than the bench's bound of 100,000 cycles; not yet shown to be a legitimate wait or a deadlock.
* `top_acc_read_dc`: two-plane cache reads across 32 dies deliver 16.99 bytes per cycle over the whole run and 19.06 in the steady window, below the specification's 26; the bottleneck is not yet found.
* `top_acc_dq_dc`: random 4 KiB reads, one outstanding per die, keep every channel's DQ bus 70.0% busy, below the specification's 80%: with tR of 4,000 cycles and no read queued behind each one, the round trip from data out to the next read's first command costs about 1,500 cycles; the bottleneck is not yet found.
* `top_acc_prog_dc`: sequential two-plane programs take 12.29 bytes per cycle from AXI, below the specification's 24; the bottleneck is not yet found.
* `top_codec_tput_dc`: the codec inside the block delivers 37.3 bits per cycle per lane at t = 40 with 20 errors while all channels read, below 64; the test measures the delivered rate, which the NAND side also bounds; not analysed.
* `top_abort_mid_dc`: the datacenter form of `top_abort_mid_boot`: after each abort during data out the buffer has 352, 352 and then 322 of 384 slots free, so slots of the aborted reads leak.
* `top_fe_dc`: the largest descriptor fetch seen is 7 descriptors where the prefetch depth of 8 is expected, and the first 14 commands split 5 and 4 over rings of weight 7 and 2 where 7 and 2 are expected; not yet determined whether the front end or the test's expectation is at fault.
* `top_host_dc`: at most 12 AXI reads and 12 writes were seen outstanding against the specification's 32 and 16; the cause is not found.

Targets missed besides the failing acceptance tests above:

* `make synth` does not complete: the boot top, the datacenter scheduler, buffer manager,
  Chien engine and lane did not finish (stopped after 12 to 131 minutes on a machine shared
  with other builds). The runs that finished meet 400 MHz and 500 MHz at the slow corner
  after synthesis, on the RTL from before this version's fixes.
* CI takes 25.8 minutes on eight cores, above the 20 minutes aimed at; the longest builds
  are the datacenter top (1,640 CPU seconds), the datacenter scheduler bench (667) and the
  datacenter codec bench (409), and the Yosys elaboration of the datacenter top.
* The four acceptance figures miss three targets (read, DQ busy, program) and the codec
  rate inside the block misses its target; no RTL attempt at those bottlenecks has been
  made yet.

Weaknesses found by the tests, by review or by reasoning, not fixed:

* Scheduler: a third retry request for a die waits at the port while that die's register is
  full, and requests behind it wait too. The chain release of a timed-out read assumes a
  read times out only in its busy phase, as the sequencer does today.
* Recovery engine and DMA: the release of an aborted idle tag is not ordered against a new
  program fetch of a reused tag; the DMA takes one release at a time, which holds the
  delivery port while one is pending; if the retry feature address is enabled again before
  the scheduler takes a done request without restore, the completion does not wait for the
  restore; an aborted read whose codec jobs are dropped completes without waiting for them.
  The per-tag state added for releases (256-entry flop vectors) has not been timed.
* Register file: a program quota below one two-plane program is accepted and would stall
  programs; a quota above the buffer less one two-plane read is refused and flagged.
* Channel: after a change write column (85h) the data waits for both T_ADL and T_CCS; no
  channel test covers a cache chain whose transfer is longer than the array time.
* Codec: every corrected sector now pays about two cycles per error word after the root
  count (the write-back waits for it): 360 cycles at t = 72 with 72 errors in the codec
  bench.
* Top-level environment: the firmware model does not restart a stopped ring; decode jobs of
  different t are not checked to overlap in the codec (the probe does not record t); the
  t+1 test finds miscorrecting patterns only at t = 4; weighted round-robin is checked on
  the dispatch order of pre-filled rings in boot, not on shares over a long window.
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

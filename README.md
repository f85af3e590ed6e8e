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
version. A `.ci/run` rehearsal on a clean clone with an empty HOME ran while the
datacenter acceptance tests and ten synthesis runs shared the machine (load average 15 to
20), so its wall-clock time is no measure of the target; the landing's own CI run times
this version. The last landing's CI run took 1,323 s (22 minutes), against the 20 minutes
aimed at.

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
  72, status failures, AXI write error, abort, retry, reset under traffic, register reset
  values and one random seed from two initial states in `make test`, and the rest in
  `make test-long`.
* `make test-long` was run on this version before `top_cache_fail_dc` and `top_wrr_dc`
  were added to it (those two have not run yet: no datacenter build was made for them on
  the shared machine in the time): of its other 28 datacenter tests, 20 passed, 7 failed
  (the four acceptance tests, `top_abort_mid_dc`, `top_fe_dc`, `top_host_dc`; all listed
  below), and `top_raw_dc` had printed nothing after 15 minutes when the run was left; it has
  no verdict (listed in `dv/known_issues.txt`). After the abort fix no datacenter top-level
  test has been run (neither those of `make test` nor those of `make test-long`: the
  datacenter build did not get the shared build lock in time); the boot top-level tests,
  the recovery engine, DMA and channel benches in both configurations and the boot codec
  bench were run on it and pass (`top_host_boot` fails as before).
  below), and `top_raw_dc` had printed nothing after 15 minutes when the run was left (its
  firmware model looped without advancing time on a buffer that eight segments cannot hold).
  After the corrections of the front-end, raw and host tests, `top_fe_dc`, `top_raw_dc` and
  `top_host_dc` pass (58, 42 and 356 s; 32 reads and 16 writes outstanding); the rest of
  `make test-long` was not run again.
* The random top-level tests run from two random initial states (`+verilator+seed+` on the
  test's line); boot has six random seeds with back-pressure and bit errors, and four
  (`top_random_f1_boot` .. `top_random_f4_boot`) that add program and erase status failures,
  die timeouts with the channel reset and aborts by tag (`+sfail_pm`, `+tmo_pm`,
  `+abort_pm`, per mille, off by default); all four pass (7 to 14 CPU-seconds each). With the
  recovery engine's cut status changed from RESET_ABORT to OK on a copy of the RTL,
  `top_random_f2_boot` fails (the die does not hold the data of a program reported OK).
  The datacenter fault seeds (`top_random_f1_dc`, `top_random_f2_dc`, make test-long) were
  not run. RESET_ABORT is accepted only for a program or erase offered to its channel before
  (unit probe); the check may match the unused second tag field of a one-tag operation.
* Planted faults (`dv/faults/`, deliberate test bugs applied to a copy, never to the
  product; `bash dv/faults/run_faults.sh`, not part of CI): a flipped bit of the encoder
  matrix (caught by `lane_dc_t4`), a flipped bit of the CRC fold matrix
  (`codec_vectors_boot`), the scheduler's same-block hold removed (`sched_rand_boot`) and
  the completions of reads dropped (`top_smoke_boot`, by its watchdog): each was caught
  when last run, before the changes of this version; not run on this version.
* `make synth` (stock OpenROAD flow on ASAP7, slang front end, OpenSTA at the slow corner
  on the synthesized netlist, ideal clocks, no wire load): the table below. It has not run
  to completion: five of its fifteen runs did not finish in the time they were given.

Not done yet: placement and routing (make pnr), coverage closure (the cover summary of
`make test` covers the boot top-level tests only: on this version 68 of 77 bins, 88.3%,
over the 36 boot top-level tests that pass; not hit: the abort points during data out, in
the codec and during delivery (their test, `top_abort_mid_boot`, fails), DECERR on a read
(a datacenter test only), `RESET_ABORT`, a retry-enabled read that needs no retry, and
t = 17, 40, 72, outside the boot range), formal beyond the common cells, mutation testing.

## Measured figures

Each figure names the test that measured it (cycles are core cycles at 400 MHz). Targets
are the requirements'. `make test` runs the unit-level tests; the top-level acceptance
tests run in `make test-long`.

| Figure | Target | Measured | Test |
|--------|--------|----------|------|
| Top: two-plane 16 KiB cache reads on 32 dies, tR 4,000, 20 errors per sector, t = 40, 100-cycle AXI latency, four pages per die: whole run / steady window | >= 26 B per cycle | 16.99 / 19.06 B per cycle (before the channel share of read reservations; not measured since) | `top_acc_read_dc` |
| Top: DQ busy on every channel, 20,000-cycle window, random 4 KiB reads one per die | >= 80% | 70.0% (worst channel; every channel 70.0%; before the channel share; not measured since) | `top_acc_dq_dc` |
| Top: codec, last codeword beat to sector result, t = 72 with 72 errors / clean sector | <= 400 / <= 24 cycles | 351 / 12 | `top_acc_codec_dc` |
| Top: sequential two-plane programs, tPROG 12,000, three pages per die, bytes taken from AXI | >= 24 B per cycle | 12.29 B per cycle | `top_acc_prog_dc` |
| Top: codec lane rate inside the block while a lane has work (worst lane), t = 40 with 20 errors, all channels reading | 64 bits per cycle per lane | not measured (the figure is new; the delivered rate, 37.3 before, is now printed unchecked) | `top_codec_tput_dc` |
| Top boot: the same lane figure, t = 8 with 4 errors (one 16-bit lane; printed, no target) | (none) | 16.00 (delivered 13.9) | `top_codec_tput` on boot, run by hand |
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

* `sched_pool_quota_dc`: the liveness assertion fires: with the program quota at one two-plane page shared by 32 dies, a queued entry waited more than the bench's bound of 100,000 cycles; not yet shown to be a legitimate wait or a deadlock.
* `top_acc_read_dc`: two-plane cache reads across 32 dies delivered 16.99 bytes per cycle over the whole run and 19.06 in the steady window, below the specification's 26, on the RTL before the channel share of read reservations; the bottleneck named by analysis of the reservation policy, not by a datacenter trace: reservations went round-robin over the dies as slots freed (each die up to three pages of 32 slots), so the 384 slots were held by whole pages of a few channels at a time and pages reserved on a busy channel held their slots while they waited for its bus. The scheduler now reserves by channel share (die scheduler chapter, Reservations); the datacenter top bench was not rebuilt on this version, so the figure with it is not measured.
* `top_acc_dq_dc`: random 4 KiB reads, one outstanding per die, kept every channel's DQ bus 70.0% busy, below the specification's 80% (before the channel share; not measured since): with tR of 4,000 cycles and no read queued behind each one, about 1,500 cycles passed from a read's data out to the die's next first command. For 80% each die's cycle must stay within about 5,800 cycles (four dies, about 1,160 cycles of data out each at t = 72), about 640 beyond tR and data out. Not measured at the datacenter top; in the boot form of the test (trace of the previous RTL) data out to the die's next operation takes 290 cycles (DMA write of the sectors 128, completion to the next command through interrupt, APB and descriptor fetch 135), and a new read's first command also waits for any data output already on the channel bus, since the bus engine runs one job at a time: in the boot form with the channel share, 151 cycles on average (at most 320) behind the other die's 550-cycle data output; at the datacenter top a 4 KiB data output takes about 1,160 cycles and three other dies share the bus. Not fixed: letting a first command in between two sectors of another die's data output needs the bus engine to pause and resume a data output job.
* `top_acc_prog_dc`: sequential two-plane programs take 12.29 bytes per cycle from AXI, below the specification's 24; the bottleneck is not yet found.
* `top_abort_mid_dc`: not run to a verdict on this version (its datacenter build never got the shared build lock in the time available). On the previous version the buffer had 352, 352 and then 322 of 384 slots free after the three aborts during data out; this version frees every slot of an aborted read (one sector result per selected sector, dropped sectors included), which makes its boot form `top_abort_mid_boot` pass.
* `top_codec_tput_dc`: the test now checks the lane rate while a lane has work (decode units streamed per cycle with a job queued or streaming, from its first unit; worst lane) against 64, instead of the delivered rate (37.3 before, bounded by the NAND side: eight channels at 4 bytes per cycle exactly feed four 64-bit lanes); the datacenter top bench was not rebuilt on this version, so the new figure has not run there (boot: 16.00 of 16).

Targets missed besides the failing acceptance tests above:

* `make synth` does not complete: the boot top, the datacenter scheduler, buffer manager,
  Chien engine and lane did not finish (stopped after 12 to 131 minutes on a machine shared
  with other builds). The runs that finished meet 400 MHz and 500 MHz at the slow corner
  after synthesis, on the RTL from before this version's fixes.
* CI time was last timed as a whole at 25.8 minutes on eight cores, above the 20 minutes
  aimed at; the estimate from the pieces measured since (see Build and test) is at least 17.
  The longest pieces are the datacenter top build (1,640 CPU seconds), the datacenter
  scheduler bench (667) and codec bench (409), and the Yosys elaboration of the datacenter
  top.
* The four acceptance figures miss three targets (read, DQ busy, program) and the codec
  rate inside the block missed its target as then defined; one RTL attempt at the read
  figure (the channel share of read reservations) is made and not yet measured at the top;
  none at DQ busy or program throughput.

Weaknesses found by the tests, by review or by reasoning, not fixed:

* Scheduler: the channel share counts a channel's landed sectors from the decode-job
  handshakes and clears the count when a read's data output ends (DATA_DONE), a timeout or
  a reset; a read aborted during data out without DATA_DONE leaves its landings counted
  until then, so the channel looks emptier (its reads get priority earlier), and a retry
  reservation is not counted at all. Both only make the share more permissive.
* Channel: a new operation's first command waits for any data output already on the
  channel bus (one bus job at a time); with one read outstanding per die this wait adds to
  every read's round trip.

* Scheduler: a read cut by a channel reset after some of its sectors landed is issued again
  on the same slot chain, whose slots the DMA may already have freed (possible wrong data).
  A fix needs the sequencer to report the sectors it landed, or the chain held until the
  command completes.
* Scheduler: a third retry request for a die waits at the port while that die's register is
  full, and requests behind it wait too. The chain release of a timed-out read assumes a
  read times out only in its busy phase, as the sequencer does today.
* Recovery engine and DMA: if the retry feature address is enabled again before the
  scheduler takes a done request without restore, the scheduler restores and the
  completion does not wait for that restore (the fix belongs to the scheduler: run the
  restore exactly when the request asks for it; not made, because the scheduler bench's
  model asks for no restore with the address enabled and would need a retry sequence with
  the address disabled). The unstop pulse that ends the DMA's stop state of an aborted idle
  tag is ordered against a program fetch of the reused tag by latency (the scheduler takes
  more than three cycles from a command to its fetch), argued in the recovery engine
  chapter and not checked by an assertion. A read that times out after part of its data
  came out completes without waiting for its sector results. The per-tag state added for
  releases (256-entry flop vectors) has not been timed.
* Register file: a program quota below one two-plane program is accepted and would stall
  programs; a quota above the buffer less one two-plane read is refused and flagged.
* Channel: after a change write column (85h) the data waits for both T_ADL and T_CCS; no
  channel test covers a cache chain whose transfer is longer than the array time.
* Codec: every corrected sector now pays about two cycles per error word after the root
  count (the write-back waits for it): 360 cycles at t = 72 with 72 errors in the codec
  bench.
* DMA and AXI master: with whole-page host buffers (one or two bursts per sector) the DMA's
  eight program-sector and eight delivery entries, not the master's ID pools, bound the
  outstanding transfers (12 reads and 12 writes in the earlier whole-page `top_host_dc`); the
  32 reads and 16 writes are reached only when the scatter lists cut sectors into several
  bursts. At 100 cycles of AXI latency this covers the throughput targets (DMA chapter);
  at several hundred cycles the eight sectors in flight per direction would limit it.
* Descriptor: eight segments of at most 4 KiB hold 32 KiB, so in the datacenter
  configuration no raw command names a whole two-plane page (32 strides of at least
  1,088 bytes; 26 sectors at t = 72); firmware splits such a page into two commands.
* Top-level environment: the firmware model does not restart a stopped ring; decode jobs of
  different t are not checked to overlap in the codec (the probe does not record t); the
  t+1 test finds miscorrecting patterns only at t = 4; weighted round-robin is checked on
  the dispatch order of pre-filled rings (fixed latency, in-order fetch data), not on shares
  over a long window.
  t+1 test finds miscorrecting patterns only at t = 4; weighted round-robin shares over a
  long window are measured only with every ring waiting on one die (`top_wrr_*`), not with
  rings spread over dies.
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

Test plan
=========

The tests are written from this specification. Expected values come from the
transaction-level reference model, from models of the specification written by the test
writers (NAND die and PHY, AXI memory, buffer), or from an independent implementation: the
galois package's BCH class, with the project's primitive polynomials, produces the
fixed-seed codewords, syndromes, locators and decode verdicts in ``dv/tests/cases``. No
expected value is taken from the RTL.

Every test runs under Verilator with assertions on, from a random initial state
(``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``), on fixed seeds,
with a cycle watchdog that fails the test. ``make test`` runs the list in
``dv/tests.txt``; tests listed in ``dv/known_issues.txt`` run and are reported without
failing the target.

Levels
------

* Common cells: one bench per cell (FIFOs with back-pressure and reset in mid-traffic,
  asynchronous FIFO at a 2.0/2.5 ns clock ratio in both directions, synchronizers,
  arbiters with fairness checks, credit counter, RAM wrappers). SymbiYosys proves the
  synchronous FIFO, the round-robin arbiter and the credit counter; the same properties
  are concurrent assertions run in Verilator.
* Codec (the hardest unit, with its own bench): encoder parity, CRC and address tag bit for
  bit against galois at t = 4, 17, 40, 72 over GF(2^14) and t = 4, 8 over GF(2^13);
  syndromes, locators, error positions, corrected output and failure verdicts; t changing
  on every back-to-back sector while earlier ones are in the solvers; random traffic with
  back-pressure on every output; reset under traffic; latency and throughput in cycles.
* Buffer manager: reservation order and quota, free-list integrity, bank arbitration under
  all clients, data integrity.
* Die scheduler: same-block order, two-plane merge, read priority and suspend, credits,
  retry exclusivity, timeout and channel reset.
* Channel (sequencer and PHY adapter) with the NAND PHY and die models: every operation
  kind, column changes, scrambler round trip, status fail, timeout and reset, credits under
  a slow receive side, DQ-busy fraction.
* AXI master and front end: ID pools, 4 KiB and 256-beat splitting, out-of-order
  responses, errors; weighted round-robin, prefetch, tag busy, invalid fields, completion
  ring wrap and phase, completion-ring-full back-pressure.
* Top level: class-based environment with the AXI memory model (random or fixed latency,
  back-pressure, out-of-order responses, injected SLVERR/DECERR), APB agent and register
  layer, firmware model (rings, doorbells, completion reaping by phase, interrupts,
  aborts), one NAND PHY and die model set per channel, the reference model and an
  end-to-end scoreboard checking every byte written to host memory, every completion and
  the ordering rules.

Corner cases
------------

================================================  ======================================
Case                                              Where
================================================  ======================================
t and t+1 errors, errors in parity and in the     codec bench, top_ecc_*, top_tplus1_*
last partial block; t+1 never delivered as clean
t changing between back-to-back sectors while     codec bench, top_tswitch_*
earlier sectors are in the solvers
a read that suspends a program, with a die        scheduler test, top_timeout_susp_*
timeout landing at the same moment
SLVERR during a retry                             top_retry_slverr_*
an abort mid data-out                             channel test, top_abort_mid_*
erased page                                       codec bench, top level
program and erase status fail                     channel test, top level
a program status failure in the middle of a       channel test, top_multi_*,
cache program chain                               top_cache_fail_*
weighted ring shares with every ring backlogged   front-end test, top_wrr_*
register reset values before any write            top_regs_reset_*
completion ring full                              front-end test
================================================  ======================================

Cover points
------------

Operation kinds (all ten opcodes); t values (4, 17, 40, 72 and random); error count per
sector (0, 1, t/2, t, t+1); planes (one, two, merged); rings (0..3) and their weights;
status codes (all nine); retry depth (0, 1, exhausted); abort points (queued, data out,
codec, delivery); AXI responses (OKAY, SLVERR, DECERR on read and write); completion ring
wrap; buffer quota reached.

The top-level covergroups (the top-level test plan, environment) are sampled by the
top-level tests of both configurations. ``make test`` prints a cover summary per
configuration, and ``make coverage`` names every bin not hit with its reason; the unit
benches have no covergroups.

Code coverage
-------------

Target: 90% of the RTL's lines and 90% of its branches (``COV_MIN``, default 90, of
``make coverage``), with every exclusion and its reason in ``dv/coverage_exclusions.txt``.

* Instrumentation: ``make test`` builds every bench once with Verilator's
  ``--coverage-line`` and ``--coverage-user``; ``dv/scripts/cov_scope.vlt`` turns the line
  coverage off for the testbench and the Verilator library, so only ``rtl/`` carries
  points. Each test writes its data file (``logs/<name>.cov.dat`` in the run folder).
  ``IDN_COVERAGE=0`` builds without instrumentation (``make coverage`` then fails).
* ``make coverage`` (run after ``make test``) builds and runs nothing: it merges the data
  files of the ``make test`` run (``verilator_coverage --write``) and reports lines and
  branches per unit (``rtl/<unit>``) and in total, each against the target with MET or
  MISSED, then the covergroup bins per configuration. It writes ``coverage/merged.dat``,
  ``coverage/report.txt`` and ``coverage/misses.txt`` (every line and branch not hit) in
  the run folder. It fails when a test of ``dv/tests.txt`` did not run, a test has no data
  file, a bench was built without instrumentation, a record or exclusion does not parse, a
  bin not hit has no reason, or a target is missed (after printing the whole report).
* A source point counts once over both configurations and all benches: it is hit when any
  bench, instance or parameter specialization of its module executed it.
* Line: an RTL source line that Verilator attributes to a coverage point (the statements of
  a process or function body, of an if, else or else-if arm, of a case item, or the line of
  a ``?:``); hit when at least one point attributed to it executed.
* Branch: one arm of a decision: the if arm and the else arm of every procedural ``if``
  (the else arm also when none is written), each case item (a missing default has no
  point), and both arms of every ``?:`` in a procedural or continuous assignment; hit when
  executed at least once. Expression (condition), toggle and FSM coverage are not measured.
* Exclusions (``dv/coverage_exclusions.txt``): the simulation-only blocks inside
  ```ifndef SYNTHESIS`` (assertions, their helper registers, RAM macro models), and the
  constant functions that are called only in ``localparam`` initializers (the compiler
  evaluates them; no run-time code executes them). The generated constant tables are
  ``localparam`` values and carry no point. Nothing else is excluded: an unreachable
  ``default`` or a saturation arm stays in the figures as a miss.

Acceptance measurements
-----------------------

Datacenter, t = 40 unless noted. Each is measured by a named test in cycles and reported by
it; the README gives each figure with the make target that measured it.

1. Two-plane 16 KiB cache reads across all 32 dies, die tR 4,000 cycles, 20 random bit
   errors per sector, fixed 100-cycle AXI latency: corrected bytes written to host memory
   divided by the cycles from the first doorbell to the last completion, at least 26 bytes
   per cycle.
2. Random 4 KiB reads, one per die: each channel's DQ-busy counter over a 20,000-cycle
   window in steady state, at least 80% for every channel.
3. t = 72 with 72 errors: cycles from the last codeword beat into the lane to the sector
   result, at most 400; a clean sector at most 24.
4. Sequential two-plane programs, tPROG 12,000 cycles: bytes read from AXI divided by the
   cycles of the measurement window, at least 24 bytes per cycle.

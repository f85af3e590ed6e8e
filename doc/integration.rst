Integration
===========

Tops
----

``idn_top_datacenter`` and ``idn_top_boot`` are the shipped tops, each a thin wrapper with
flat ports around ``idn_top_flat``, which declares the configuration's struct types with
``IDN_TYPEDEFS`` and instantiates ``idn_top``. An SoC that prefers struct ports instantiates
``idn_top`` directly with the types of ``IDN_TYPEDEFS(CFG)``.

Ports
-----

============================  ===========  ==================================================
Port group                    Clock        Notes
============================  ===========  ==================================================
``clk_host_i``                             500 MHz in the reference flow
``rst_host_ni``               async        active low; released synchronously inside
``clk_core_i``                             400 MHz in the reference flow
``rst_core_ni``               async        active low; released synchronously inside
``m_axi_*``                   clk_host     AXI4 master: INCR bursts of the full bus width,
                                           never across 4 KiB, up to 32 reads and 16 writes
                                           outstanding on distinct IDs
``apb_*``                     clk_host     APB4 slave, 16-bit address, 32-bit data
``phy_*_o``, ``phy_*_i``      clk_core     one NAND PHY interface per channel, see the
                                           interface chapter; ``phy_rb_n_i`` is asynchronous
``irq_cpl_o``, ``irq_err_o``  clk_host     levels, synchronized inside
============================  ===========  ==================================================

The two clocks are asynchronous to each other. Every crossing is inside the block: the AXI
bridge (asynchronous FIFOs with Gray pointers), the APB bridge (handshake synchronizers),
the interrupt synchronizers and the R/B# synchronizers. The reference constraints
(Reference flow below) do not declare clock groups: every path between ``clk_host`` and
``clk_core`` has a maximum delay of the smaller clock period (2,000 ps at the stated
clocks), in both directions, and no hold check. The bound keeps the skew between the bits
of a Gray pointer below one source period; clock groups or a false path on these paths
would remove it. SoC constraints keep the same bound and drop only the hold check.

File lists
----------

``rtl/rtl.f`` lists every RTL source in compile order (paths relative to the repository
root, include directory ``rtl/common``); ``rtl/top/top.f`` adds the tops. Each unit folder
has its own list. The define ``SYNTHESIS`` removes the assertions; ``IDN_ASAP7_MACROS``
maps RAM arrays over 4,096 bits to the ASAP7 platform macros.

Reference flow
--------------

``make synth`` (``syn/synth.sh``) synthesizes and times the design with the stock OpenROAD
flow in ``$FLOW_HOME`` on the ASAP7 platform, at the slow corner (WC: SS libraries,
0.63 V, 100 C), at the stated clocks: ``clk_core`` 400 MHz (2,500 ps) and ``clk_host``
500 MHz (2,000 ps). The runs are listed in ``syn/runs.txt``: the boot configuration whole
(``idn_top_boot``) and each distinct unit of the datacenter configuration once (a repeated
unit, such as a lane, a solver or a channel, once). ``make synth RUNS="boot dc_kes"``
runs a subset. Each run:

1. The flow's synthesis (``make synth`` of the flow with the run's ``syn/RUN/config.mk``):
   Yosys with ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc`` (the flow's own ABC
   mapping to the slow-corner cells still runs), the define ``IDN_ASAP7_MACROS`` and the
   slow-corner Liberty files.
2. OpenSTA (``syn/sta.tcl``) on the flow's netlist (``1_2_yosys.v``) with the same Liberty
   files and ``syn/idn.sdc``: ideal clocks and no wire load. Before placement the reset
   nets are not buffered, so only data pins are timed: the recovery and removal checks
   of the asynchronous reset pins are off.

The table (``BUILD/syn/results.md``, printed at the end) gives per run the cells, the
macros, the area (macros included), the worst setup slack, the worst path's start and end
point and its logic depth. For a hierarchical netlist (the boot top) a second table gives
the cells and area per unit instance of ``idn_top``: each kept module's own cells, from its
section of the flow's statistics, times its instance count, summed over the modules of the
unit's instance path (``g_chan[*]`` sums both channels; ``(top)`` is the glue outside the
units); the sum over all modules must equal the design's cell count, else that table is a
FAIL row. A run whose synthesis, timing or report fails is a FAIL row; a FAIL row or a
negative slack makes the target fail.

Settings shared by every run are in ``syn/flow.mk``: sources from ``rtl/rtl.f``, the
macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, ``CORNER = WC`` (``CORNERS = WC
BC`` with ``WC_LIB_FILES`` and ``BC_LIB_FILES`` for a layout), ``MACRO_PLACE_HALO = 2 2``
and an empty ``ADDER_MAP_FILE``. The unit tops of ``syn/tops`` instantiate one unit with
the configuration's struct types (``idn_syn_pkg``) and its ports unchanged; units
without type parameters (register file, scheduler, recovery engine, APB bridge) are their
own top.

Macros. With ``IDN_ASAP7_MACROS`` the RAM wrappers tile every array over 4,096 bits from
the macro of smallest total area. In both configurations the buffer banks
(``idn_ram_sp``) map to ``fakeram7_128x64``: boot two banks of five macros (one column,
five rows; 10 macros), datacenter four banks of 120 macros (eight columns of the 512-bit
word, fifteen rows; 480 macros). The two-port tables (``idn_ram_tp``) map to
``fakeregfile_128x64`` and ``fakeregfile_32x46``: boot the front end's descriptor store
(one 128x64) and scatter-list table (ten 32x46); datacenter the front end's completion
entries (4), scatter-list table (14) and descriptor store (twelve 32x46), the scheduler's
command store and program order (8) and the recovery engine's state (8). These counts
come from elaborating the shipped tops with Yosys (``read_slang`` with
``IDN_ASAP7_MACROS``).

Constraints (``syn/idn.sdc``, one file for every run). Each run has the clocks whose
ports it has. Every other port has an input and output delay on its clock: the AXI4, APB4
and interrupt ports and the host reset on ``clk_host`` (in runs with the host clock), every
other port on ``clk_core``.

* Reference. The other side of a port, its sender or receiver, is a flop clocked by the
  same balanced clock tree as the unit's flops, as in one layout of the block or in an SoC
  that balances the block's clock with its neighbours'. Every port delay is measured from
  the clock edge at the clock's reference flop, the first standard-cell flop it clocks
  (``-reference_pin``), which carries its propagated clock-tree latency at each corner once
  the layout has a clock tree (with the ideal clocks of ``make synth``, the edge at the
  clock port). OpenSTA keeps one reference per port and clock, so the maximum and the
  minimum delay of a port share it.
* Maximum (setup): 30% of the clock's period outside the design (750 ps on ``clk_core``,
  600 ps on ``clk_host``), so a path from an input to a flop has 70% of the period and a
  path from an input through to an output 40%.
* Minimum (hold), a short external path. Inputs 0 ps: the sender's edge may come earlier
  than the reference flop's by the tree's skew, and its clock-to-output delay, at least
  32.2 ps (``DFFHQNx1``, the smallest of the platform's flops, at the fast corner), covers
  up to that much; the wire is not counted. The path from the port to its first flop then
  covers that flop's hold and its clock's lateness against the reference flop. Outputs
  -45 ps: the data stays 45 ps after the reference flop's edge for a receiving flop on the
  same tree. 45 ps is the largest hold time of the platform's flops (ASAP7 RVT
  ``DFFHQN``, ``DFFHQ``, ``DFFASRHQN``) for data and clock transitions up to 80 ps at the
  slow corner, 41.5 ps, rounded up; at the fast corner, where hold paths are short, the
  largest is 22.7 ps, so the same value leaves 22 ps for the receiver's edge to come
  later than the reference flop's (3.5 ps at the slow corner). A side whose edge differs
  by more is outside this budget; such a path is checked where both sides are timed
  together. A path between two units is budgeted on both sides, and the receiver's input
  check covers it alone.
* The crossings between the clocks, all inside ``idn_fifo_async``,
  ``idn_handshake_sync`` and ``idn_sync``: a maximum delay of the smaller period,
  2,000 ps, in both directions, and no hold check; no clock groups. A Gray pointer
  changes at most once per source period, and the destination samples the old or the new
  value while the skew between its bits stays below one source period; the bound on the
  delay bounds that skew (from ``clk_host`` the source period is 2,000 ps, below the
  destination's 2,500 ps). The FIFO storage and the handshake data are stable for at
  least ``STAGES`` destination cycles before they are sampled (``idn_fifo_async`` and
  ``idn_handshake_sync`` in the common cells chapter).
* R/B# is asynchronous: no requirement from the port to the first flop of its
  synchronizer. The raw reset ports of a shipped top feed the reset synchronizers only
  and carry no requirement.

``make synth`` reports the ports' hold paths in each run's timing report
(``BUILD/syn/RUN/RUN.timing.rpt``) without checking them: with ideal clocks and before the
layout's hold repair they are not figures to meet.

Results are in ``syn/results.md`` (rows written by ``make synth``, per run).
Every run that finished meets setup timing at the slow corner. A run that did not finish
within the session is marked so there, with the time it ran; its timing is unknown.
The boot top has not been laid out whole (see the layout section below).

Layout
------

``make pnr`` (``syn/pnr.sh``) lays out the smallest shipped configuration, the boot
configuration, with the stock OpenROAD flow in ``$FLOW_HOME`` (ASAP7), from synthesis
through floorplan, placement, clock tree, global and detailed routing to the flow's
final report. It is not part of the per-landing CI. The boot top synthesizes to about
454,000 cells (``make synth``, hierarchical), far more than the 40,000 cells above which
the requirement allows the layout to go unit by unit, so each distinct unit of the boot
configuration is laid out on its own, a repeated unit once (the two channels are one
run). The runs are listed in ``syn/pnr_runs.txt``; ``make pnr RUNS="pnr_regs pnr_buf"``
runs a subset, one after the other, with ``NUM_CORES`` threads (3 when unset).

Configuration. ``syn/pnr.mk`` is the one include of every layout run: it selects the
boot configuration for the unit tops (define ``IDN_CFG=IDN_CFG_BOOT``, read by
``idn_syn_pkg``) and includes ``syn/flow.mk``, so sources, synthesis settings, macros,
corners and the SDC are those of ``make synth``. Each run's ``syn/pnr_<unit>/config.mk``
only names its unit top, with few exceptions: for the AXI and APB bridges the host-clock
mapping period (and, for the AXI bridge, the memory limit of its flop FIFOs), for the lane
the memory limit, area script and module-by-module mapping of its synthesis run, and for
the front end a detailed-placement reach of 100 um (``DETAIL_PLACEMENT_ARGS``), because
the tie cells of its tables' constant inputs, left by global placement in the halo strip
between a column of tables and the core edge, are up to 60 um from a free row, beyond
the placer's default reach of about 27 um. The unit tops of ``syn/tops`` bring every port
of the unit out as a top port; the register file, the recovery engine and the APB bridge,
which take only a configuration parameter, have their own tops (``idn_syn_regs``,
``idn_syn_rec``, ``idn_syn_apb_bridge``), so that they take the boot configuration.
Layout settings:
``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60`` and, for the macros,
``MACRO_PLACE_HALO = 2 2`` (2 um on each side, in ``syn/flow.mk``). Corners: the flow
times and repairs at both ``CORNERS = WC BC`` (WC: SS libraries, BC: FF libraries, each
with the macros' Liberty). Hold repair, after the clock tree and after global routing,
leaves a margin of 10 ps (``HOLD_SLACK_MARGIN = 10`` in ``syn/pnr.mk``): the flow repairs
no hold after detailed routing, whose extracted parasitics can take a few ps from a path
the repair left at zero. The hold repair may insert buffers up to the design's instance
count (``IDN_HOLD_MAX_BUFFER_PERCENT = 100`` in ``syn/pnr.mk``, passed to every timing
repair by ``syn/pnr_stage.tcl``; OpenROAD's default is 20%) and stops the run past that: a
part whose input ports write a RAM macro directly needs several hold buffers per data bit
(the macros' hold time is 50 ps, a port's minimum input delay 0 ps): 2,764 in the tag
table (after the clock tree and after global routing), 41% of its 6,753 final cells.

Constraints. The SDC is ``syn/idn.sdc``, the one of ``make synth``: the clocks at the
stated periods (``clk_core`` 2,500 ps, and ``clk_host`` 2,000 ps where the unit has that
port, as the AXI and APB bridges do), on every other port a maximum input or output delay
of 30% of its clock's period and the minimum delays of a short external path (0 ps on
inputs, -45 ps on outputs), both from the reference flop's clock edge, and the crossing and
R/B# exceptions, all as described above. From the clock tree on, the reference flop's edge
carries its propagated latency, so the ports' budgets are counted between flops of one
balanced tree: an input's path to its first flop must cover that flop's hold and its
clock's lateness against the reference flop, and an output must hold its data 45 ps after
the reference flop's edge. ``syn/pnr_report.tcl`` writes the worst hold slack of the paths
from an input and of the paths to an output per corner (``whs_in_WC``, ``whs_out_WC``,
``whs_in_BC``, ``whs_out_BC`` in ``6_idn_pnr.txt``; they are within WHS) and their worst
paths (``6_idn_ports.rpt``). The difference from
synthesis is the reset checks: ``make synth`` times data pins only, because before
placement the reset nets have no buffer tree; the layout times the recovery and removal
checks of the asynchronous reset pins from placement on. ``syn/pnr_stage.tcl``, sourced
by the flow after each step has loaded its design, switches them off while no standard
cell is placed (the floorplan) and on from global placement on, through the clock tree,
routing and the final report. In a unit top the reset port is the released reset of a
synchronizer outside the unit, so it is timed like any input (30% of the period outside
at most, 0 ps at least: its removal check is a real one).
No clock is relaxed and no exception is added for the layout.

Parts of a unit. The codec and the scheduler are past what one run fits on this machine,
so each is laid out by its parts: every distinct sub-module instance of the unit, a
repeated part once. The codec's parts are the dispatch (``u_disp``, ``pnr_codec_disp``),
a lane (``g_lane[*]``, ``pnr_lane``), the solver pool (``u_pool``, ``pnr_kes_pool``), a
Chien engine (``g_chien[*]``, ``pnr_chien``) and the correction unit (``u_corr``,
``pnr_corr``); the scheduler's are a per-die engine (``g_die[*]``, ``pnr_sched_die``),
the reservation unit (``u_res``, ``pnr_sched_res``), the channel share (``u_share``,
``pnr_sched_share``), the retry request queue (``u_rtq``, ``pnr_sched_rtq``), the
operation builder (``u_bld``, ``pnr_sched_bld``) and the event path (``u_evq``,
``pnr_sched_evq``). Each part has its own top in ``syn/tops`` (``idn_syn_<part>``: the
module with the boot configuration, port for port, by name) and its own run folder, with
the same include (``syn/pnr.mk``) and the same SDC: each port of a part gets the SDC's
input or output delays, 30% of its clock's period at most and those of a short external
path at least, from the part's reference flop, like the ports of a unit. Those delays are
a budget, not the delays of the logic that drives or takes the port inside the unit.
What a part's run does not check: the paths between parts through the unit's own glue
(in the codec the syndrome arbiter, the clean-sector check and its FIFO, the degree
FIFO, the Chien engine pick, the result and encode-done merges and the slot tracking; in
the scheduler the command store and its read port priority, the program fetch queue, the
release arbiter, the credit and timeout logic and the wiring from the die engines' views
to the shared logic) are timed only by ``make synth`` of the whole unit (before placement,
at WC, without the wires of a layout), and the glue itself is not laid out. A path that
leaves one part late and enters another early can meet both parts' budgets and still fail
in a layout of the whole unit.

Hierarchical runs. A unit laid out by parts can also be laid out whole, with the stock
flow's block mode: its parts are blocks, each laid out on its own to an abstract, and the
unit's own run places the blocks as macros and lays out the glue between them. Two such
runs exist: ``pnr_codec`` (``idn_syn_codec``, the codec: blocks ``idn_syn_codec_disp``,
``idn_syn_lane``, ``idn_syn_kes_pool``, ``idn_syn_chien`` and ``idn_syn_corr``) and
``pnr_chan`` (``idn_syn_chan``, one channel: blocks ``idn_syn_seq`` and ``idn_syn_phy``).
The parent's ``config.mk`` names its blocks in ``BLOCKS`` (the part tops of ``syn/tops``);
each block has a folder under the parent's, ``syn/pnr_codec/idn_syn_lane/config.mk`` for
instance, which sets ``IDN_BLOCK = 1``, includes the part's own run
(``syn/pnr_lane/config.mk``, so its settings are the part's) and takes the nickname
``<parent nickname>_<block>``, where the stock flow looks for it. The include and the SDC
are the same as every run's (``syn/pnr.mk``, ``syn/idn.sdc``). They are not in
``syn/pnr_runs.txt``: ``make pnr RUNS=pnr_codec`` runs one by name.

* A block is laid out from synthesis to the final report, like a part, then to its
  abstract (the flow's ``generate_abstract``): a LEF view of the routed block (its pins
  and, over its whole area, obstructions on the layers it uses) and a Liberty timing
  model per corner (``<block>_WC.lib``, ``<block>_BC.lib``) written by OpenSTA from the
  routed netlist with its extracted parasitics and propagated clock: the delay from the
  clock pin to each output, the setup and hold requirement of each input (the reset input
  included) and the delay of every path from an input through to an output
  without a flop. A block routes up to M5 only (``MAX_ROUTING_LAYER = M5``) under its own
  power grid (``syn/pnr_block_pdn.tcl``: M1 and M2 rails, M5 stripes that are its power
  pins, an M4/M5 ring, and the platform's M4-M5 connection of any RAM or register-file
  macro inside it, as in the correction unit), so that the parent can route and strap
  over it from M6 on: the parent's power grid is the platform's grid for a design with
  blocks (M5 and M6 ring and stripes, M6 connected down to each block's M5 pins).
* The parent's synthesis reads the unit's whole RTL and then, in the flow's canonicalize
  hook (``syn/pnr_blocks.tcl``), replaces every instance of module ``idn_<part>`` by its
  block ``idn_syn_<part>``, read by the flow as a black box from the block's timing model;
  the hook stops when a block stands for no module or a port differs in name, direction
  or width between the module and the block. The parent's standard cells are its glue.
  With ``CORNERS`` set, the stock abstract step writes no ``<block>_typ.lib`` that the
  stock Makefile would add to the libraries: ``syn/pnr.mk`` sets the parent's Liberty
  lists itself, the blocks' slow models at WC (and in the list synthesis reads), their
  fast models at BC.
* ``make pnr RUNS=pnr_codec`` (``syn/pnr.sh``) lays out the blocks first, ``PNR_JOBS`` at a
  time (one when unset), each with its log, exit status, run time and peak memory in
  ``BUILD/pnr/pnr_codec/<block>.*``, and the parent only when every block finished; a block
  whose abstract is complete from an earlier run that finished is not run again. Each block
  has its row (``pnr_codec/<block>``, read from the block's own reports, with its abstract
  required) and the parent its own, read from the parent's reports with the same checks:
  every net routed, no router violation, no constraint finding, no negative setup or hold
  slack at WC and BC, recovery and removal included. The stock rule that builds a block
  names, beside its LEF view, a ``<block>_typ.lib`` that the abstract step does not write
  when ``CORNERS`` is set; so the parent's own run writes each block's abstract once more,
  at its start, from the block's routed layout (the block is not laid out again; the time is
  in the parent's).

What a hierarchical run checks beyond its parts: the paths between blocks through the
glue and between the unit's ports and the blocks, with the routed wires of the parent and
each block's own delays from its routed layout instead of the parts' port budgets. The
paths inside a block are checked in the block's own run, under the SDC's 30% budgets at
its ports; the parent does not time them again (the model keeps the block's boundary
timing only). The models are of the block's timing at each corner with its own clock tree;
the parent's clock tree ends at each block's clock pin.

Report. After the flow's final report, ``syn/pnr_report.tcl`` writes the worst setup and
hold slack at each corner (all path groups, recovery and removal included, with the
parasitics extracted from the routed design), whether every net is routed and the count
of constraint findings (unclocked flops, unconstrained endpoints, ports without a delay,
loops). ``syn/pnr.sh`` builds the table (``BUILD/pnr/results.md``, printed at the end):
per run the standard cells, the area (macros included), the core utilization, WNS and
WHS at WC and BC, the violations left in the detailed router's report (checked against
the router's own count) and the flow's run time and peak memory. A run is a FAIL row when
the flow did not finish, a report, section or figure is missing or does not parse, a net
is unrouted, the router left a violation, a constraint check has a finding or a slack is
negative; any FAIL row makes the target fail.

Runs. The table below is as ``make pnr`` printed it (``syn/pnr.sh``), one run at a time
with ``NUM_CORES=3`` on a machine shared with other work. It and the runs described after
it are of the earlier constraints: the minimum port delays equal to the maximum ones (no
hold check at a port could fail), the port delays from the clock port's ideal edge, and
the crossings from ``clk_host`` bounded by 2,500 ps. The rows rerun with the constraints
described above are in the README, Layout results. Cells are the standard cells of
the final design (tap, tie, clock-tree and repair buffers included, fill cells not);
the time is the whole flow, the memory that of its largest step (the detailed router).

=====================  =====  ====  =====  ======  ======  ======  ======  ===  ==============
Run                    Cells  Area  Util   WNS WC  WHS WC  WNS BC  WHS BC  DRC  Time, memory
=====================  =====  ====  =====  ======  ======  ======  ======  ===  ==============
``pnr_regs``           21570  2512  46.8%  595.6   80.8    1195.4  33.8    0    24 min, 6.6 GB
``pnr_buf``            9572   4671  42.1%  324.4   74.5    697.4   13.3    0    15 min, 5.3 GB
``pnr_axi_master``     21897  2953  42.1%  423.2   83.4    738.9   37.1    0    19 min, 7.2 GB
``pnr_dma``            25867  3536  41.9%  779.5   82.0    921.6   36.8    0    23 min, 8.4 GB
``pnr_axi_bridge``     19578  2861  42.0%  367.3   48.1    899.9   21.2    0    29 min, 7.0 GB
``pnr_apb_bridge``     1410   207   46.4%  957.7   67.1    1200.3  30.6    0    4 min, 1.6 GB
``pnr_codec_disp``     1428   133   53.8%  223.1   85.7    647.4   38.7    0    3 min, 1.5 GB
``pnr_chien``          9972   1498  42.0%  958.2   83.3    1365.3  38.0    0    16 min, 4.6 GB
``pnr_sched_share``    2669   293   46.3%  765.2   72.5    891.0   32.6    0    3 min, 1.7 GB
``pnr_sched_bld``      3798   500   48.9%  644.3   95.2    839.4   41.9    0    5 min, 2.2 GB
``pnr_sched_res``      4839   518   46.1%  170.9   87.5    636.9   39.0    0    6 min, 2.5 GB
``pnr_sched_rtq``      5807   801   41.8%  1232.8  100.3   1525.3  44.6    0    7 min, 2.8 GB
``pnr_sched_evq``      7683   1071  42.3%  733.9   98.1    884.3   44.2    0    9 min, 5.1 GB
=====================  =====  ====  =====  ======  ======  ======  ======  ===  ==============

``pnr_regs`` (the register file, ``u_regs``; 16,196 cells after the flow's synthesis)
routed every net with no violation left and meets setup and hold at both corners.
``pnr_buf`` (the buffer manager, ``u_buf``; 6,255 cells and 10 ``fakeram7_128x64``
macros after synthesis) did the same. The macro placer (``rtl_macro_placer``) took the
2 um halo on each side and put the ten macros along the edges of the core with at least
3.98 um between the edges of two macros (two halos, less the placement grid) and 2 um
from the core boundary; the standard cells fill the middle. Area and utilization
include the macros (3,612 um2; standard cells alone take 14.1% of the core). Hold at BC
is the closest figure of the buffer manager, 13.3 ps.
``pnr_axi_master`` (the AXI master with its two read and two write clients,
``u_axi_master``; 20,459 cells after synthesis) also routed clean and meets setup and
hold at both corners.

The reset checks on their own (``syn/pnr_report.tcl``, worst path of the asynchronous
path group, ps): recovery at WC 1300.2, 1655.5 and 1599.3 and removal at BC 670.7,
613.6 and 644.1 for ``pnr_regs``, ``pnr_buf`` and ``pnr_axi_master``. The final report
step of ``pnr_regs`` was run once more after these lines were added to the report
script (the flow's ``clean_finish`` and ``finish``); its other figures did not change.

``pnr_dma`` (the DMA, ``u_dma``; 24,428 cells after synthesis) routed clean and meets
setup and hold at both corners; its reset checks: recovery at WC 1585.5, removal at BC
627.3.

``pnr_axi_bridge`` (the AXI clock-domain bridge, ``u_axi_bridge``, the one unit run with
both clocks; 18,741 cells after synthesis, the asynchronous FIFOs' storage in flops)
routed clean and meets setup and hold at both corners, the crossing paths under the SDC's
one-period maximum delay included in the worst setup slack; its reset checks: recovery at
WC 1350.5, removal at BC 512.5.

``pnr_apb_bridge`` (the APB4 bridge, ``u_apb_bridge``, both clocks; 1,048 cells after
synthesis, through its own boot unit top ``idn_syn_apb_bridge``) and ``pnr_codec_disp``
(the codec's dispatch, ``u_codec.u_disp``, a part of the codec; 897 cells) routed clean
and meet setup and hold at both corners; reset checks: recovery at WC 1454.6 and 1824.9,
removal at BC 540.0 and 698.7.
``pnr_chien`` (a Chien search engine, ``u_codec.g_chien[*]``, one per lane, laid out
once; 9,109 cells after synthesis) routed clean and meets setup and hold at both
corners; reset checks: recovery at WC 1719.8, removal at BC 675.0.
The scheduler's channel share (``pnr_sched_share``, ``u_sched.u_share``; 1,989 cells
after synthesis), operation builder (``pnr_sched_bld``, ``u_sched.u_bld``; 2,566),
reservation unit (``pnr_sched_res``, ``u_sched.u_res``; 3,824), retry request queue
(``pnr_sched_rtq``, ``u_sched.u_rtq``; 5,470) and event path (``pnr_sched_evq``,
``u_sched.u_evq``; 7,129), parts of the scheduler, routed clean and meet setup and hold at
both corners; reset checks: recovery at WC 1628.1, 1832.0, 1723.9, 1719.4 and 1718.3,
removal at BC 717.8, 687.4, 687.8, 681.4 and 679.9.

Layout runs of the copyback version (figures in the README, Layout results). The front end
and the channel are laid out by their parts, as the codec and the scheduler are, since their
whole runs do not fit beside other work in this machine's memory (the front end's whole run
was killed twice in detailed routing): ``pnr_fe_fetch``, ``pnr_fe_tags``, ``pnr_fe_cpl``,
``pnr_fe_disp`` and ``pnr_seq``, ``pnr_phy``. The XOR engine and its read-out unit have runs
of their own (``pnr_xor``, ``pnr_xor_rdo``). Routed clean at both corners in this version:
the codec's lane, solver pool and correction unit, the PHY adapter, the completion writer and
the dispatch. The sequencer's first run missed setup by 143.3 ps at WC on the path from a
timing register through the tCA compare to the bus outputs, which the part's input and
output delays leave 40% of the period; its compares are now registered from the counters'
next values, and the run of that RTL routed clean (WNS +233.4 ps at WC, WHS +34.2 ps at BC).
The ring fetch and the tag table routed and met timing, but the flow stopped
in its final stream merge: the platform has no layout of its macros and the flow allowed
only the RAMs (``fakeram``) as empty cells, not the register files (``fakeregfile``);
``syn/pnr.mk`` now allows both. The ring fetch's run with that setting
(``make pnr RUNS="pnr_fe_fetch pnr_fe_tags"``) finished: ``pnr_fe_fetch`` 5,765 cells,
939 um2, 44.0%, WNS +632.5 / +827.2 ps and WHS +83.0 / +36.7 ps at WC / BC, no router
violation, 59 minutes and 4.1 GB; the tag table's run had not finished when these lines
were written.

The unit tops in ``syn/tops`` connect every port of their unit by name; seven of them had
missed ports their units gained (lane status outputs, codec dispatch lane depth, the
scheduler's program-choice and copyback ports, the retry queue's head RAM port, the DMA's XOR
ports, the recovery engine's outcome and poison ports), so synthesis dropped the logic
behind the unconnected ports in those runs (``pnr_lane`` of this version, ``pnr_codec_disp``
and ``pnr_sched_res`` of earlier ones, ``make synth`` of ``dc_lane``). They are corrected, and
``make lint``'s slang pass reads every unit top in both configurations with an unconnected
port an error.

Hierarchical runs of this version (``make pnr RUNS=pnr_codec``, blocks one at a time with
``NUM_CORES=3`` beside other work on a loaded machine). The codec's dispatch block
(``pnr_codec/idn_syn_codec_disp``) routed clean under the block settings (M5 the top
routing layer) and meets setup and hold at both corners: 1,466 cells, 138 um2, 53.4%,
WNS +230.3 / +645.2 ps and WHS +97.8 / +43.8 ps at WC / BC, no router violation, 13
minutes and 1.5 GB, abstract written (LEF view, WC and BC models; recovery at WC
1822.6 ps, removal at BC 699.9 ps). The solver pool's block (``idn_syn_kes_pool``) was
stopped in its first detailed-routing pass after 71 minutes (its global route had no
overflow, M4 8.6% and M5 4.1% used; the router's pin access alone took about 13 minutes
in global routing and 17 in detailed routing), to free the run slot; the lane, Chien
engine and correction unit blocks and the codec's parent run were not started, nor the
channel's run (``pnr_chan``), so neither unit has a hierarchical row. The parent's steps
were run only on a scratch top outside the project (the dispatch block and a register
stage of glue): the canonicalize hook replaced ``idn_codec_disp`` by the block after the
port check, the macro placer placed the block with its 2 um halo, the power grid inserted
the block's connection grid (M6 down to its M5 pins), and placement and the clock tree
ran, but global routing failed with congestion both times it was tried: overflow 50 at
the flow's 40% utilization (13 minutes, 0.5 GB) and 827 at 10% (12 minutes), nearly all of
it within about 10 um of the block. The dispatch block is 18.2 um square with 469 pins
(about 6.4 pins per um of its edge, on M4 and M5 only), more than the wires around it can
take; a larger die for such a block, its pins on more layers, or the dispatch left in the
parent's glue would be the next attempts, none made. So the parent side of a
hierarchical run (its routing, final report and row) has not finished on any design, and
the codec's parent would meet the same dispatch block.

Not run on this version: the recovery engine, the DMA, the XOR engine and read-out unit,
the scheduler's parts (its per-die engine never), and reruns of the ring fetch, tag table
and lane; the glue of the units laid out by parts (codec about 4,200 cells and
scheduler about 39,000 in the earlier estimate, front end and channel not estimated) and
the assembly of the units at the top level. No gate-level simulation of a routed netlist has
been run. ``make pnr`` therefore does not yet meet the release requirement.


Gate-level checks
-----------------

``make gls`` (``dv/scripts/gls.sh``) runs the two gate-level checks of the release on
the boot configuration's synthesized netlist. It is not part of the per-landing CI. Its
steps, each reported as one PASS or FAIL line with its times (logs in ``BUILD/gls``):

1. Synthesis: the stock flow's synthesis of ``idn_top_boot`` (``syn/boot``, hierarchical,
   as ``make synth`` runs it and in the same work folder, ``BUILD/syn/boot``, so an up to
   date netlist is reused). The netlist is the flow's ``1_2_yosys.v``; it is never
   committed. Every standard-cell type in it must have a model.
2. Flop models: the behavioral flop models of the Verilator build against the platform's
   (see Models below).
3. X start, in Icarus Verilog (``dv/gls/tb_gls_xstart.v``): every net and flop of the
   netlist starts at X; both resets are asserted from time 0 with both clocks running
   (``clk_host`` 2.0 ns, ``clk_core`` 2.5 ns), held for 20 core cycles and released
   together, between clock edges; the reset synchronizers then release the internal
   resets. All inputs stay idle: no AXI response (the slave ready to accept), no APB
   transfer, every R/B# high, no DQ data. From the release on, for 200 core cycles
   (``GLS_CHECK_CYCLES``), every control output is sampled on the falling edge of its
   clock: ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``, ``m_axi_arvalid_o``,
   ``m_axi_rready_o``, ``apb_pready_o``, ``irq_cpl_o`` and ``irq_err_o`` on ``clk_host``;
   every bit of ``phy_ce_n_o``, ``phy_cle_o``, ``phy_ale_o``, ``phy_we_o``, ``phy_re_o``,
   ``phy_dq_oe_o``, ``phy_dqs_oe_o`` and ``phy_dqs_gate_o`` on ``clk_core``. The first X or
   Z fails the run, naming the output, the cycle and the value. The data outputs (AXI
   address and write data, APB read data, DQ) are not checked, since their valid or enable
   is low; the count of their X bits at the end is printed for information. The bench is
   plain Verilog with the boot configuration's port widths (Icarus reads neither the
   package nor struct ports); a width that differs from the netlist's makes Icarus warn
   about the port, and the script fails on that warning.
4. Top-level test, in Verilator: the row ``top_smoke_boot`` of ``dv/tests.txt`` (one
   program and one read per plane setting, with bit errors corrected by the read; its own
   checks of completions, host bytes and flash contents) on ``tb_idn_top`` with the
   netlist in place of the RTL top. ``dv/gls/tb_gls_top.f`` is the bench's file list with
   ``rtl/top`` replaced by ``dv/gls/idn_top.sv``, a module ``idn_top`` with the RTL top's
   parameters and struct ports that maps them field by field onto the netlist's flat ports
   (as ``idn_top_flat`` does the other way); of the RTL only ``idn_pkg`` is compiled, for
   the environment. The bench is built with ``IDN_TB_NO_PROBE``: its probes, traces and
   its check that no unit handshake inside the top is valid during the core reset read
   internal RTL signals that the netlist does not have; the smoke test's own checks use
   none of them. Build and run options are those of ``dv/scripts/run_tests.sh``
   (assertions on, random initial state, the seed derived from the test name), without
   coverage.

Models. The platform's standard-cell Verilog is read from
``$FLOW_HOME/platforms/asap7/verilog/stdcell`` at build time, never copied into the
project: the RVT files of the AO, INVBUF, OA and SIMPLE groups and of the SEQ group (the
flow maps to RVT cells only). These are simulation models: gate primitives for the
logic; the flops are user-defined primitive tables (``altos_dff`` for ``DFFHQx4``,
``altos_dff_sr_0`` for ``DFFASRHQNx1``, the two flop types of the netlist, which has no
latch and no clock-gate cell) behind ``specify`` blocks with zero path delays and timing
checks whose delayed inputs drive the function. Icarus connects those delayed inputs to
the undelayed ones and ignores the checks; the X-start check uses all five files
unchanged, so the flops' X behaviour is the platform's. Verilator 5.052 reads them too
(the primitive tables included; it ignores the ``specify`` blocks, warning
``SPECIFYIGN``, switched off), but not at the size of the whole netlist: a first build
with them was stopped after 14 minutes at 13 GB, still in Verilator's own passes, when
the shared machine ran out of memory. Measured
on the register file's netlist alone (15,915 cells, Verilator to C++ only): 10.8 s, 0.52 GB
and 29 MB of C++ with the platform's flop tables, 9.9 s, 0.38 GB and 8.7 MB with
behavioral flops. The Verilator build therefore keeps the platform's logic cells and takes
the flops from ``dv/gls/asap7_seq_models.v`` (behavioral ``always`` blocks of the
platform's flop types, the same function; Verilator is two-state, so the tables' X rows
have no effect there). ``make gls`` compares them with the platform's tables each time it
runs (``dv/gls/tb_gls_seq_eq.v``, in Icarus, with a copy of the models renamed): all
nine modeled flop types side by side, 20,000 rounds of random data, both clock edges and,
one round in eight, one of the two asynchronous inputs low (as the netlist drives them),
the outputs compared after every edge. They differ in one case
only, which the netlist never creates (every ``DFFASRHQNx1`` has one of the two tied
high): with both asynchronous inputs low, the release of one takes effect in the
behavioral model at the next clock or reset edge, in the table at once. A netlist cell type
without a model in either set fails the script by name. Both simulations are zero-delay
functional simulations; no timing is checked by them. The netlist's RAM macros
(``fakeram7_128x64``, ``fakeregfile_128x64``, ``fakeregfile_32x46``) use the project's
models in ``dv/common/macro_models`` (the platform's macro Verilog is for synthesis only):
read data one cycle after the read, X after a write, an idle cycle or a read of the word
written in the same cycle.

Result (``make gls`` on this version, on a machine shared with other runs; times are
wall-clock): PASS, 31 minutes in all with the netlist up to date.

- Synthesis: 474,515 standard cells (63,124 of them flops: 45,422 ``DFFHQx4`` and
  17,702 ``DFFASRHQNx1``) and 21 macros; 5 minutes and 1.5 GB when it has to run (the
  flow's own figures), 1 s when the netlist is up to date.
- Flop models: PASS (under 1 s).
- X start: PASS. No X or Z on any control output in the 200 core cycles (251 host
  cycles) after the reset release; Icarus built the netlist in 22 s (5.4 GB) and ran it
  in 31 s (2.0 GB). After the 200 cycles the AXI addresses, write data and strobes and
  the DQ outputs are still X (datapath registers without reset, loaded with their
  valid); the APB read data and ``apb_pslverr_o`` are known. No RTL change was needed.
  A copy of the bench with the core reset never asserted fails at the first core cycle
  (``phy_ce_n_o`` X), so the check does catch an X on a control output.
- ``top_smoke_boot`` on the netlist: PASS (4 commands and 4 completions checked, 6,144
  host bytes, 12 sectors on the flash with their BCH parity; 43,478 core cycles). The
  Verilator build took 30 minutes and 9.5 GB (Verilator's own passes 15 minutes, the C++
  build with two jobs 15; an earlier build of the same netlist on a less loaded machine
  took 21 minutes, 5 of them the C++ build); the run 23 s.

Not covered: timing (both simulations are zero-delay; the netlist's timing is the
subject of ``make synth`` and ``make pnr``), the routed netlist, the datacenter
configuration, and any top-level test other than ``top_smoke_boot``.

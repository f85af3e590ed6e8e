# Idaho-NFC timing constraints for the reference flow (OpenROAD flow, ASAP7; times in ps).
# One file for every run under syn/: the shipped tops and the unit tops of syn/tops. A run
# has the clocks whose ports it has: clk_core_i or clk_i (core clock, 400 MHz) and
# clk_host_i (host AXI and APB clock, 500 MHz).
#
# Resets: before placement the reset nets are not yet buffered, so only data pins are
# timed (the timing script of make synth switches the recovery and removal checks off);
# from placement on the recovery and removal checks of the released resets are timed.

set core_period 2500
set host_period 2000

# Input and output delays. The other side of a port (its sender or receiver) is a flop
# clocked by the same balanced clock tree as this unit's flops (as in one layout of the
# block, or an SoC that balances the block's clock with its neighbours'): every port delay
# is measured from the clock edge at one of this unit's flops, the reference flop
# (-reference_pin: the first standard-cell flop of the clock), which carries its
# propagated clock-tree latency at each corner once there is a clock tree (before it,
# with ideal clocks, the edge at the clock port). OpenSTA keeps one reference per port and
# clock, so the maximum and the minimum delay share it.
#
# Maximum: 30% of the port's clock period is spent outside the design, so a path from an
# input port to a flop has 70% of the period, and a path through a unit from an input to
# an output port (for example a ready that depends on a valid) has 40%.
set io_share 0.3

# Minimum: the shortest external path, so that a port's hold check is a real one.
# - Input: 0 ps. The sender's edge may come earlier than the reference flop's by the skew
#   of the tree; its clock-to-output delay, at least 32.2 ps (ASAP7 RVT DFFHQNx1 at the
#   fast corner, the smallest of the platform's flops), covers up to that much skew, and
#   the wire is not counted. The path from the port to its first flop must cover that
#   flop's hold and its clock's lateness against the reference flop.
# - Output: -rx_hold = -45 ps: the data must stay 45 ps after the reference flop's edge
#   for a receiving flop on the same tree. 45 ps is the largest hold time of the
#   platform's flops (ASAP7 RVT DFFHQN, DFFHQ, DFFASRHQN) for data and clock transitions
#   up to 80 ps at the slow corner, 41.5 ps, rounded up; at the fast corner, where hold
#   paths are short, the largest is 22.7 ps, so the same 45 ps leaves 22 ps for the
#   receiver's edge to come later than the reference flop's (3.5 ps at the slow corner).
# A side whose edge differs by more is outside this budget and is checked where both
# sides are timed together. A path between two units is budgeted on both sides: the
# receiver's input check covers it alone.
set rx_hold 45
set in_min 0
set out_min [expr {-$rx_hold}]

# The reference flop of a clock: the first standard-cell flop that it clocks; -reference_pin
# and its clock pin, or nothing (the clock port) when the run has no such flop.
proc idn_ref_pin {clk} {
  foreach pin [all_registers -clock $clk -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]]} {
      return [list -reference_pin $pin]
    }
  }
  return {}
}

set core_clk_ports [get_ports -quiet {clk_core_i clk_i}]
set host_clk_ports [get_ports -quiet {clk_host_i}]
set have_host [expr {[llength $host_clk_ports] > 0}]

create_clock -name clk_core -period $core_period $core_clk_ports
if {$have_host} {
  create_clock -name clk_host -period $host_period $host_clk_ports
}

# Ports of the host domain (only in runs that have the host clock): the AXI4 master port,
# the APB4 port, the interrupts and the host reset. Every other port is in the core domain.
proc idn_host_port {name} {
  foreach pat {m_axi_* apb_* irq_* rst_host_ni} {
    if {[string match $pat $name]} {
      return 1
    }
  }
  return 0
}

set host_in {}
set core_in {}
foreach p [all_inputs] {
  set n [get_full_name $p]
  if {[lsearch -exact {clk_core_i clk_i clk_host_i} $n] >= 0} {
    continue
  }
  if {$have_host && [idn_host_port $n]} {
    lappend host_in $p
  } else {
    lappend core_in $p
  }
}
set host_out {}
set core_out {}
foreach p [all_outputs] {
  if {$have_host && [idn_host_port [get_full_name $p]]} {
    lappend host_out $p
  } else {
    lappend core_out $p
  }
}

set core_max [expr {$io_share * $core_period}]
set core_ref [idn_ref_pin clk_core]
set_input_delay -max $core_max -clock clk_core {*}$core_ref $core_in
set_input_delay -min $in_min -clock clk_core {*}$core_ref $core_in
set_output_delay -max $core_max -clock clk_core {*}$core_ref $core_out
set_output_delay -min $out_min -clock clk_core {*}$core_ref $core_out
if {$have_host} {
  set host_max [expr {$io_share * $host_period}]
  set host_ref [idn_ref_pin clk_host]
  set_input_delay -max $host_max -clock clk_host {*}$host_ref $host_in
  set_input_delay -min $in_min -clock clk_host {*}$host_ref $host_in
  set_output_delay -max $host_max -clock clk_host {*}$host_ref $host_out
  set_output_delay -min $out_min -clock clk_host {*}$host_ref $host_out
}

# Crossings between clk_core and clk_host. Every path between the two clocks goes through
# a common synchronizer cell: the Gray pointers and the storage read of idn_fifo_async
# (AXI bridge), the request, acknowledge and held data register of idn_handshake_sync
# (APB bridge), and the idn_sync of the interrupts. A Gray pointer changes one bit per
# source clock edge, at most once per source period; the destination samples a correct
# value (the old or the new pointer) as long as the skew between the pointer's bits is
# below one source period, so that no two of its changes are in flight at the same
# destination edge. A maximum delay bounds that skew (every path's delay lies between 0
# and the bound): from clk_host (2,000 ps) to clk_core the bound is 2,000 ps, not the
# destination period of 2,500 ps; both directions take the smaller of the two periods,
# 2,000 ps. The storage read and the handshake data are stable for at least STAGES
# destination cycles before they are sampled and settle well inside that bound. No hold
# check: the edges of the two clocks have no fixed relation. No clock groups: they would
# drop the maximum delay as well.
if {$have_host} {
  set xing_max [expr {min($core_period, $host_period)}]
  set_max_delay $xing_max -from [get_clocks clk_host] -to [get_clocks clk_core]
  set_max_delay $xing_max -from [get_clocks clk_core] -to [get_clocks clk_host]
  set_false_path -hold -from [get_clocks clk_host] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_host]
}

# R/B# comes from the dies, asynchronous to every clock, and enters the first flop of the
# PHY adapter's two-flop synchronizer (idn_sync u_rb_sync) directly: no setup or hold
# requirement from the port to that flop.
set rb_sync_cells [get_cells -quiet -hierarchical *u_rb_sync*]
if {[llength $rb_sync_cells] > 0} {
  set_false_path -from [all_inputs] -to $rb_sync_cells
}

# The raw reset ports of a shipped top feed the reset synchronizers (idn_rst_sync): the
# assertion is asynchronous and the release comes from the synchronizer's last flop, so
# the ports carry no timing requirement. In a unit top the reset ports are the released
# resets of the synchronizers and are timed like any input.
if {[llength [get_cells -quiet -hierarchical *u_rst_core*]] > 0} {
  set_false_path -from [get_ports -quiet {rst_core_ni rst_host_ni}]
}

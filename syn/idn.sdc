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

# Input and output delays: 30% of the port's clock period is spent outside the design, so
# a path from an input port to a flop has 70% of the period, and a path through a unit
# from an input to an output port (for example a ready that depends on a valid) has 40%.
set io_share 0.3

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

set_input_delay [expr {$io_share * $core_period}] -clock clk_core $core_in
set_output_delay [expr {$io_share * $core_period}] -clock clk_core $core_out
if {$have_host} {
  set_input_delay [expr {$io_share * $host_period}] -clock clk_host $host_in
  set_output_delay [expr {$io_share * $host_period}] -clock clk_host $host_out
}

# Crossings between clk_core and clk_host. Every path between the two clocks goes through
# a common synchronizer cell: the Gray pointers and the storage read of idn_fifo_async
# (AXI bridge), the request, acknowledge and held data register of idn_handshake_sync
# (APB bridge), and the idn_sync of the interrupts. The asynchronous FIFO's documentation
# asks for a maximum delay of one destination period and no hold requirement on these
# paths: one period keeps the bits of a Gray pointer within one sampling edge of each
# other, and the storage and the handshake data, which are stable for at least STAGES
# destination cycles before they are sampled, settle well inside it. The same bound is
# applied to the handshake and interrupt synchronizers. No hold check: the edges of the
# two clocks have no fixed relation.
if {$have_host} {
  set_max_delay $core_period -from [get_clocks clk_host] -to [get_clocks clk_core]
  set_max_delay $host_period -from [get_clocks clk_core] -to [get_clocks clk_host]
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

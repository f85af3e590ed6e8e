# Timing of a synthesized netlist at the slow corner (OpenSTA), for make synth.
# Environment: IDN_LIBS (Liberty files of the corner), IDN_NETLIST, IDN_TOP, IDN_SDC and
# IDN_OUT (report prefix). Writes IDN_OUT.timing.rpt (the worst setup paths and the ports'
# hold paths) and IDN_OUT.summary (one "key value" line per figure). Exits non-zero when a
# step fails.

foreach lib $::env(IDN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(IDN_NETLIST)
link_design $::env(IDN_TOP)

# Before placement the reset nets are not buffered: time data pins only (no recovery or
# removal checks on the asynchronous reset pins).
set sta_recovery_removal_checks_enabled 0

read_sdc $::env(IDN_SDC)

set out $::env(IDN_OUT)
set sum [open $out.summary w]

# Setup checks that cannot be made: unclocked flops, unconstrained endpoints, inputs
# without an input delay, outputs without an output delay, loops. Every finding is
# written to IDN_OUT.check.rpt and counted in the summary.
check_setup -verbose > $out.check.rpt
set findings [sta::check_timing_cmd 1 1 1 1 1 1 1]

set ends [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -sort_by_slack]
if {[llength $ends] == 0} {
  puts stderr "sta.tcl: no constrained setup path"
  exit 1
}
set pe [lindex $ends 0]

# A port by its name, a pin of a cell by the cell's name (for a flop, the register).
proc idn_point {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

# Everything from the path end first: reading its points, or another search (the total
# negative slack), frees it.
puts $sum "wns [sta::format_time [$pe slack] 1]"
puts $sum "start [idn_point [get_property $pe startpoint]]"
puts $sum "end [idn_point [get_property $pe endpoint]]"
# Logic depth: the cells that drive a point of the path after its startpoint.
set depth -1
foreach pt [get_property $pe points] {
  if {[[get_property $pt pin] is_driver]} {
    incr depth
  }
}

puts $sum "depth $depth"
puts $sum "tns [format %.1f [total_negative_slack -max]]"
puts $sum "checks [llength $findings]"
close $sum

set rpt [open $out.timing.rpt w]
close $rpt
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout} \
  -digits 1 >> $out.timing.rpt
# The ports' hold checks (input and output minimum delays), reported only: before the
# clock tree and the layout's hold repair, with ideal clocks, they are not yet figures to
# meet.
report_checks -path_delay min -from [all_inputs -no_clocks] -fields {fanout} -digits 1 \
  >> $out.timing.rpt
report_checks -path_delay min -to [all_outputs] -fields {fanout} -digits 1 \
  >> $out.timing.rpt
# The crossings between the two clocks (maximum delay of the smaller period).
if {[llength [get_clocks -quiet clk_host]] > 0} {
  report_checks -path_delay max -from [get_clocks clk_host] -to [get_clocks clk_core] \
    -fields {fanout} -digits 1 >> $out.timing.rpt
  report_checks -path_delay max -from [get_clocks clk_core] -to [get_clocks clk_host] \
    -fields {fanout} -digits 1 >> $out.timing.rpt
}
report_tns >> $out.timing.rpt
report_wns >> $out.timing.rpt
exit 0

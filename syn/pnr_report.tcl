# Sourced by the layout flow of make pnr after its final report (routed design, parasitics
# of the final step loaded): writes REPORTS_DIR/6_idn_pnr.txt, one "key value" line per
# figure, read by syn/pnr.sh. Slacks in ps, worst over all path groups and clocks,
# recovery and removal included (they are setup and hold checks of the reset pins).
set idn_f [open $::env(REPORTS_DIR)/6_idn_pnr.txt w]
foreach idn_corner $::env(CORNERS) {
  foreach {idn_key idn_mm} {wns -max whs -min} {
    set idn_ws [sta::worst_slack $idn_mm -corner $idn_corner]
    puts $idn_f "${idn_key}_$idn_corner [format %.1f $idn_ws]"
  }
}
# Reset recovery (setup-like) and removal (hold-like) checks alone: the worst path of the
# asynchronous path group per corner, "none" when the design has no such check.
foreach idn_corner $::env(CORNERS) {
  foreach {idn_key idn_mm} {rec max rem min} {
    set idn_p [find_timing_paths -path_group asynchronous -path_delay $idn_mm \
      -corner $idn_corner -group_path_count 1]
    if {[llength $idn_p] == 1} {
      set idn_ws [format %.1f [get_property [lindex $idn_p 0] slack]]
    } else {
      set idn_ws none
    }
    puts $idn_f "${idn_key}_$idn_corner $idn_ws"
  }
}
# The ports' hold checks alone (already within WHS): the worst hold slack of the paths
# from an input port (clocks excluded) and of the paths to an output port, per corner,
# "none" when the unit has no such path; the worst paths in REPORTS_DIR/6_idn_ports.rpt.
set idn_rpt $::env(REPORTS_DIR)/6_idn_ports.rpt
set idn_r [open $idn_rpt w]
close $idn_r
foreach idn_corner $::env(CORNERS) {
  foreach {idn_key idn_dir idn_ports} [list in -from [all_inputs -no_clocks] \
    out -to [all_outputs]] {
    set idn_p [find_timing_paths $idn_dir $idn_ports -path_delay min -corner $idn_corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $idn_p] > 0} {
      set idn_ws [format %.1f [get_property [lindex $idn_p 0] slack]]
    } else {
      set idn_ws none
    }
    puts $idn_f "whs_${idn_key}_$idn_corner $idn_ws"
    report_checks $idn_dir $idn_ports -path_delay min -corner $idn_corner \
      -group_path_count 3 -endpoint_path_count 1 -fields {slew cap} -digits 1 >> $idn_rpt
  }
}
# Routing: nets without a route (the flow stops before this step when there are any).
puts $idn_f "routed [expr {[design_is_routed] ? 1 : 0}]"
# Constraints: unclocked flops, unconstrained endpoints, ports without an input or output
# delay, multiple clocks, loops, generated clocks (the same checks as make synth).
check_setup -verbose > $::env(REPORTS_DIR)/6_idn_check_setup.txt
puts $idn_f "checks [llength [sta::check_timing_cmd 1 1 1 1 1 1 1]]"
puts $idn_f "complete 1"
close $idn_f

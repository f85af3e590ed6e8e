# Sourced by the layout flow of make pnr after a step has loaded its design: times the
# recovery and removal checks of the asynchronous resets once the cells are placed. In the
# floorplan no cell has a location and the reset nets have no buffer tree yet, so only
# data pins are timed there, as in make synth.
set idn_placed 0
foreach idn_inst [[ord::get_db_block] getInsts] {
  if {[$idn_inst isPlaced] && ![[$idn_inst getMaster] isBlock]} {
    set idn_placed 1
    break
  }
}
set sta_recovery_removal_checks_enabled $idn_placed
puts "idn_pnr: recovery and removal checks [expr {$idn_placed ? {on} : {off}}]"

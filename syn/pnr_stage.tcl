# Sourced by the layout flow of make pnr after a step has loaded its design: times the
# recovery and removal checks of the asynchronous resets once the cells are placed, and sets
# the hold repair's buffer limit (below). In the floorplan no cell has a location and the
# reset nets have no buffer tree yet, so only data pins are timed there, as in make synth.
set idn_placed 0
foreach idn_inst [[ord::get_db_block] getInsts] {
  if {[$idn_inst isPlaced] && ![[$idn_inst getMaster] isBlock]} {
    set idn_placed 1
    break
  }
}
set sta_recovery_removal_checks_enabled $idn_placed
puts "idn_pnr: recovery and removal checks [expr {$idn_placed ? {on} : {off}}]"

# Hold repair may insert buffers up to IDN_HOLD_MAX_BUFFER_PERCENT of the design's instances
# (syn/pnr.mk); the stock call keeps OpenROAD's default of 20%. A small part whose input
# ports write a RAM macro directly needs more: the macros' hold time is 50 ps and a port's
# minimum input delay is 0 ps (syn/idn.sdc), so each such data bit takes several hold
# buffers (the tag table's 460 write-data bits stopped the clock-tree step at 802 buffers,
# the default limit; it takes 2,764). The stock helper is wrapped once per step.
if {[info exists ::env(IDN_HOLD_MAX_BUFFER_PERCENT)] && [info procs repair_timing_helper] ne ""
    && [info procs idn_repair_timing_stock] eq ""} {
  rename repair_timing_helper idn_repair_timing_stock
  proc repair_timing_helper {args} {
    idn_repair_timing_stock {*}$args -max_buffer_percent $::env(IDN_HOLD_MAX_BUFFER_PERCENT)
  }
}

# Canonicalize hook (SYNTH_CANONICALIZE_TCL) of a hierarchical layout run of make pnr
# (syn/pnr.mk): after the flow has read the unit's RTL, every instance of a laid-out
# sub-module becomes an instance of its block. Block idn_syn_<part> (IDN_PNR_BLOCKS) is the
# part's synthesis top, idn_<part> with the boot types on its ports, port for port; the
# flow has read it as a black box from the block's timing model. The elaborated modules
# idn_<part>$<instance path> are replaced and removed with their sub-modules. Stops when a
# block stands for no module, has no black box, or a port differs in name, direction or
# width between the module and the block (the block's power pins aside).

# Ports of a module (also a black box) as a sorted list of "direction name width"; the
# power pins of a block's timing model (VDD, VSS) are left out.
proc idn_ports {mod} {
  set ports {}
  foreach line [split [tee -q -s result.string dump "=$mod/x:*"] "\n"] {
    if {[regexp {^\s*wire (?:width (\d+) )?(input|output|inout) \d+ \\(\S+)$} $line -> \
      width dir name]} {
      if {$name in {VDD VSS}} {
        continue
      }
      lappend ports "$dir $name [expr {$width eq {} ? 1 : $width}]"
    }
  }
  return [lsort $ports]
}

foreach idn_blk $::env(IDN_PNR_BLOCKS) {
  if {![regsub {^idn_syn_} $idn_blk {idn_} idn_src]} {
    error "idn_pnr_blocks: block $idn_blk is not named idn_syn_<part>"
  }
  if {[llength [tee -q -s result.string select -list-mod "=$idn_blk"]] != 1} {
    error "idn_pnr_blocks: no black box of block $idn_blk (its timing model not read)"
  }
  set idn_bports [idn_ports $idn_blk]
  set idn_mods [tee -q -s result.string select -list-mod "${idn_src}\$*"]
  if {[llength $idn_mods] == 0} {
    error "idn_pnr_blocks: block $idn_blk stands for no module $idn_src in the design"
  }
  foreach idn_mod $idn_mods {
    set idn_mports [idn_ports $idn_mod]
    if {$idn_mports ne $idn_bports} {
      error "idn_pnr_blocks: ports of $idn_mod differ from block $idn_blk:\
        module {$idn_mports}, block {$idn_bports}"
    }
    puts "idn_pnr_blocks: $idn_mod -> block $idn_blk"
    chtype -map $idn_mod $idn_blk
    delete =$idn_mod
  }
}
# The replaced modules' sub-modules are no longer used.
hierarchy -top $::env(DESIGN_NAME)

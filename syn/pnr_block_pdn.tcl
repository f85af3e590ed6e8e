# Power grid of a block of a hierarchical layout run (make pnr; a block's config sets
# IDN_BLOCK = 1, see syn/pnr.mk). The block's grid stops at M5 so that the parent can
# route and strap over it on M6 and above: M1 and M2 rails under the standard cell rows,
# M5 stripes, an M4/M5 ring; the M5 stripes are the block's power pins, which the parent's
# grid (the platform's grid for a design with blocks) connects from M6. The RAM and
# register-file macros inside a block have their power pins on M4 and are connected to the
# M5 stripes above them, as in the platform's grid for a design without blocks.

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} \
  -core_offset {0.084}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
  -offset {1.5} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M4 M5}

# Macros inside the block (both orientation groups), 2 um halo as MACRO_PLACE_HALO.
define_pdn_grid -name {block_macro_1} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {block_macro_1} -layers {M4 M5}
define_pdn_grid -name {block_macro_2} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {block_macro_2} -layers {M4 M5}

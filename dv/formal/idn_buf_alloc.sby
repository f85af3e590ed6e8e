# Formal proof of the reservation grant, free list and frees of idn_buf_alloc: four slots
# with MAX_RD = 2 (one plane of two sectors), five slots (the pointers wrap at a count that
# is not a power of two) with MAX_RD = 2.
[tasks]
s4
s5
s4_slots

[options]
mode prove

[engines]
# Property-directed reachability: the free-list RAM contents must be tied to the
# reference bitmap by invariants that PDR finds.
abc pdr

[script]
s4: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_onehot_to_bin.sv idn_rr_arb.sv idn_buf_alloc.sv idn_buf_alloc_props.sv --top idn_buf_alloc_props -G SLOTS=4 -G PLANES=1 -G SPP=2
s5: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_onehot_to_bin.sv idn_rr_arb.sv idn_buf_alloc.sv idn_buf_alloc_props.sv --top idn_buf_alloc_props -G SLOTS=5 -G PLANES=1 -G SPP=2
s4_slots: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_onehot_to_bin.sv idn_rr_arb.sv idn_buf_alloc.sv idn_buf_alloc_props.sv --top idn_buf_alloc_props -G SLOTS=4 -G PLANES=1 -G SPP=2 -G SLOT_ENV=1
prep -top idn_buf_alloc_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_ram_pkg.sv
../../rtl/common/idn_ram_tp_macro.sv
../../rtl/common/idn_ram_tp.sv
../../rtl/common/idn_onehot_to_bin.sv
../../rtl/common/idn_rr_arb.sv
../../rtl/buf/idn_buf_alloc.sv
idn_buf_alloc_props.sv

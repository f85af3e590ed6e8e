# Formal proof of idn_fifo: flop FIFOs of depth 4 and 3, a fall-through FIFO of depth 3 and
# a RAM-backed FIFO of depth 5 (the RAM wrapper in its flop-array form).
[tasks]
d4
d3
d3_ft
d5_ram

[options]
mode prove

[engines]
# Property-directed reachability: plain k-induction does not close without extra
# invariants on the pointers and hold state; PDR finds them.
abc pdr

[script]
d4: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_fifo.sv idn_fifo_props.sv --top idn_fifo_props -G DEPTH=4
d3: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_fifo.sv idn_fifo_props.sv --top idn_fifo_props -G DEPTH=3
d3_ft: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_fifo.sv idn_fifo_props.sv --top idn_fifo_props -G DEPTH=3 -G FALL_THROUGH=1
d5_ram: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_fifo.sv idn_fifo_props.sv --top idn_fifo_props -G DEPTH=5 -G USE_RAM=1
prep -top idn_fifo_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_ram_pkg.sv
../../rtl/common/idn_ram_tp_macro.sv
../../rtl/common/idn_ram_tp.sv
../../rtl/common/idn_fifo.sv
idn_fifo_props.sv

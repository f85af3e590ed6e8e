# Formal proof of the pointer, full and empty logic of idn_fifo_async (flop storage):
# depth 4 and 2 with two synchronizer stages, depth 4 with three. Both clocks are free
# inputs of the global solver step (multiclock). (Depth 8 with three stages also passes,
# in about 40 CPU-seconds; it is not run by make formal.)
[tasks]
d4_s2
d2_s2
d4_s3

[options]
mode prove
multiclock on

[engines]
# Property-directed reachability: the synchronizer chains need invariants (each stage one
# step of the far pointer behind the next) that PDR finds.
abc pdr

[script]
d4_s2: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_sync.sv idn_ram_2clk.sv idn_fifo_async.sv idn_fifo_async_props.sv --top idn_fifo_async_props -G DEPTH=4 -G STAGES=2
d2_s2: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_sync.sv idn_ram_2clk.sv idn_fifo_async.sv idn_fifo_async_props.sv --top idn_fifo_async_props -G DEPTH=2 -G STAGES=2
d4_s3: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_sync.sv idn_ram_2clk.sv idn_fifo_async.sv idn_fifo_async_props.sv --top idn_fifo_async_props -G DEPTH=4 -G STAGES=3
prep -top idn_fifo_async_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_sync.sv
../../rtl/common/idn_ram_2clk.sv
../../rtl/common/idn_fifo_async.sv
idn_fifo_async_props.sv

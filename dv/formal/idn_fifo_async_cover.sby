# Cover run of idn_fifo_async (depth 4, two synchronizer stages, flop storage, both clocks
# free): the pessimistic flags are reachable, full and empty at once and full with no entry
# left. It passes when every cover statement of idn_fifo_async_props is reached.
[tasks]
d4_s2

[options]
mode cover
multiclock on
depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_sync.sv idn_ram_2clk.sv idn_fifo_async.sv idn_fifo_async_props.sv --top idn_fifo_async_props -G DEPTH=4 -G STAGES=2
prep -top idn_fifo_async_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_sync.sv
../../rtl/common/idn_ram_2clk.sv
../../rtl/common/idn_fifo_async.sv
idn_fifo_async_props.sv

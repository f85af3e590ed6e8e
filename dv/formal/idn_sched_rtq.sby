# Formal proof of idn_sched_rtq: two tags on two dies, two tags on three dies (three
# channels of one die), the command store answering within two cycles.
[tasks]
t2_d2
t2_d3

[options]
mode prove

[engines]
# Property-directed reachability: the lists (head, tail, next RAM) must be tied to the
# reference queues by invariants that PDR finds.
abc pdr

[script]
t2_d2: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_sched_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_onehot_to_bin.sv idn_rr_arb.sv idn_sched_rtq.sv idn_sched_rtq_props.sv --top idn_sched_rtq_props -G NUM_TAGS=2 -G NUM_CH=1 -G DIES_PER_CH=2
t2_d3: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_sched_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_onehot_to_bin.sv idn_rr_arb.sv idn_sched_rtq.sv idn_sched_rtq_props.sv --top idn_sched_rtq_props -G NUM_TAGS=2 -G NUM_CH=3 -G DIES_PER_CH=1
prep -top idn_sched_rtq_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/sched/idn_sched_pkg.sv
../../rtl/common/idn_ram_pkg.sv
../../rtl/common/idn_ram_tp_macro.sv
../../rtl/common/idn_ram_tp.sv
../../rtl/common/idn_onehot_to_bin.sv
../../rtl/common/idn_rr_arb.sv
../../rtl/sched/idn_sched_rtq.sv
idn_sched_rtq_props.sv

# Formal proof of idn_sched_rtq: two tags on two dies, the command store answering within
# two cycles. (Two tags on three dies also passes, in about 190 CPU-seconds, and four tags
# on two dies does not close within 10 minutes; neither is run by make formal.)
[tasks]
t2_d2

[options]
mode prove

[engines]
# Property-directed reachability: the lists (head, tail, next RAM) must be tied to the
# reference queues by invariants that PDR finds.
abc pdr

[script]
t2_d2: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_sched_pkg.sv idn_ram_pkg.sv idn_ram_tp_macro.sv idn_ram_tp.sv idn_onehot_to_bin.sv idn_rr_arb.sv idn_sched_rtq.sv idn_sched_rtq_props.sv --top idn_sched_rtq_props -G NUM_TAGS=2 -G NUM_CH=1 -G DIES_PER_CH=2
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

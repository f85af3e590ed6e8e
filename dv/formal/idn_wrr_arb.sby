# Formal proof of idn_wrr_arb: four requesters with 2-bit weights, three requesters with
# 3-bit weights.
[tasks]
n4_w2
n3_w3

[options]
mode prove

[engines]
# Property-directed reachability: the turn state (priority mask, owner, transfers used)
# and the counters of the wrapper need invariants that PDR finds.
abc pdr

[script]
n4_w2: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_onehot_to_bin.sv idn_wrr_arb.sv idn_wrr_arb_props.sv --top idn_wrr_arb_props -G N=4 -G WEIGHT_W=2
n3_w3: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_onehot_to_bin.sv idn_wrr_arb.sv idn_wrr_arb_props.sv --top idn_wrr_arb_props -G N=3 -G WEIGHT_W=3
prep -top idn_wrr_arb_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_onehot_to_bin.sv
../../rtl/common/idn_wrr_arb.sv
idn_wrr_arb_props.sv

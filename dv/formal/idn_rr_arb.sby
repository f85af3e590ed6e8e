# Formal proof of idn_rr_arb with four requesters.
[tasks]
n4

[options]
mode prove

[engines]
# Property-directed reachability: plain k-induction does not close without extra
# invariants on the pointers and hold state; PDR finds them.
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_onehot_to_bin.sv idn_rr_arb.sv idn_rr_arb_props.sv --top idn_rr_arb_props -G N=4
prep -top idn_rr_arb_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_onehot_to_bin.sv
../../rtl/common/idn_rr_arb.sv
idn_rr_arb_props.sv

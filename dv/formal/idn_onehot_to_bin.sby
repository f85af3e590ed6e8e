# Formal proof of idn_onehot_to_bin with N = 1, 5, 8 and 16 (combinational: every input
# value is checked in one step, so the induction closes at once).
[tasks]
n1
n5
n8
n16

[options]
mode prove
depth 2

[engines]
# k-induction: no state, the assertions hold in every step.
smtbmc yices

[script]
n1: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_onehot_to_bin.sv idn_onehot_to_bin_props.sv --top idn_onehot_to_bin_props -G N=1
n5: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_onehot_to_bin.sv idn_onehot_to_bin_props.sv --top idn_onehot_to_bin_props -G N=5
n8: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_onehot_to_bin.sv idn_onehot_to_bin_props.sv --top idn_onehot_to_bin_props -G N=8
n16: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_onehot_to_bin.sv idn_onehot_to_bin_props.sv --top idn_onehot_to_bin_props -G N=16
prep -top idn_onehot_to_bin_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_onehot_to_bin.sv
idn_onehot_to_bin_props.sv

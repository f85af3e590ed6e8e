# Formal proof of idn_credit_cnt with MAX = 5, one and two returns per cycle.
[tasks]
max5_ret1
max5_ret2

[options]
mode prove

[engines]
# k-induction: the properties are inductive as written.
smtbmc yices

[script]
max5_ret1: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_credit_cnt.sv idn_credit_cnt_props.sv --top idn_credit_cnt_props -G MAX=5 -G MAX_RET=1
max5_ret2: read_slang -DSYNTHESIS -DFORMAL idn_pkg.sv idn_credit_cnt.sv idn_credit_cnt_props.sv --top idn_credit_cnt_props -G MAX=5 -G MAX_RET=2
prep -top idn_credit_cnt_props

[files]
../../rtl/common/idn_pkg.sv
../../rtl/common/idn_credit_cnt.sv
idn_credit_cnt_props.sv

# Formal proof of idn_secded_enc and idn_secded_dec: 16 data bits in one codeword
# (16 + 6), combinational and staged decoder, and 32 data bits in two codewords of 16. Every
# data word, every single error and every double error position of the codewords (data and
# check bits).
[tasks]
w16_pipe0
w16_pipe1
w32_cw16_pipe0

[options]
mode prove
depth 2

[engines]
# k-induction: the combinational form has no state and the staged form's state is set by
# the previous cycle's inputs alone, so the properties are inductive as written. Bitwuzla:
# yices stalled on the XOR network of the 16-bit induction step (earlier form of the cells).
smtbmc bitwuzla

[script]
w16_pipe0: read_slang -DSYNTHESIS -DFORMAL idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv --top idn_secded_props -G DATA_W=16 -G CW_DATA_W=16 -G PIPE=0
w16_pipe1: read_slang -DSYNTHESIS -DFORMAL idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv --top idn_secded_props -G DATA_W=16 -G CW_DATA_W=16 -G PIPE=1
w32_cw16_pipe0: read_slang -DSYNTHESIS -DFORMAL idn_secded_pkg.sv idn_secded_enc.sv idn_secded_dec.sv idn_secded_props.sv --top idn_secded_props -G DATA_W=32 -G CW_DATA_W=16 -G PIPE=0
prep -top idn_secded_props

[files]
../../rtl/common/idn_secded_pkg.sv
../../rtl/common/idn_secded_enc.sv
../../rtl/common/idn_secded_dec.sv
idn_secded_props.sv

+incdir+dv/xor
dv/xor/xor_tb_pkg.sv
dv/xor/idn_xor_if.sv
dv/xor/tb_idn_xor.sv

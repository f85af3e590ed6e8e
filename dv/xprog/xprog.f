+incdir+dv/xprog
dv/xprog/xprog_tb_pkg.sv
dv/xprog/idn_xprog_if.sv
dv/xprog/tb_idn_xprog.sv

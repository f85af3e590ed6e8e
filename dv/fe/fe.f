+incdir+dv/fe
dv/fe/tb_fe_pkg.sv
dv/fe/tb_fe_if.sv
dv/fe/tb_idn_fe.sv

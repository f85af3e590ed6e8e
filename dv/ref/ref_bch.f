+incdir+dv/ref
dv/ref/idn_ref_pkg.sv
dv/ref/tb_ref_bch.sv

dv/rec/rec_tb_pkg.sv
dv/rec/idn_rec_if.sv
dv/rec/tb_idn_rec.sv
+incdir+dv/rec

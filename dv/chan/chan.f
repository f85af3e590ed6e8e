-f dv/nand/nand.f
+incdir+dv/chan
+incdir+dv/chan/tests
dv/chan/idn_chan_if.sv
dv/chan/idn_chan_tb_pkg.sv
dv/chan/tb_idn_chan.sv

dv/buf/buf_tb_pkg.sv
dv/buf/idn_buf_if.sv
dv/buf/tb_idn_buf.sv
+incdir+dv/buf

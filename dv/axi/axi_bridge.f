+incdir+dv/axi
dv/axi/tb_axi_pkg.sv
dv/axi/tb_axi_if.sv
dv/axi/tb_idn_axi_bridge.sv

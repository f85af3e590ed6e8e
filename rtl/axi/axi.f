rtl/axi/idn_axi_bridge.sv
rtl/axi/idn_axi_split.sv
rtl/axi/idn_axi_rresp.sv
rtl/axi/idn_axi_wpath.sv
rtl/axi/idn_axi_master.sv

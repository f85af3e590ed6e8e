rtl/top/idn_top.sv
rtl/top/idn_top_flat.sv
rtl/top/idn_top_datacenter.sv
rtl/top/idn_top_boot.sv

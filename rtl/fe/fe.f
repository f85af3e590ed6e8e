rtl/fe/idn_fe_check.sv
rtl/fe/idn_fe_bkt.sv
rtl/fe/idn_fe_fetch.sv
rtl/fe/idn_fe_xor.sv
rtl/fe/idn_fe_cred.sv
rtl/fe/idn_fe_disp.sv
rtl/fe/idn_fe_tags.sv
rtl/fe/idn_fe_cpl_store.sv
rtl/fe/idn_fe_cpl.sv
rtl/fe/idn_fe.sv

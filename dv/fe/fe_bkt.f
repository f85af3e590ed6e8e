dv/fe/tb_idn_fe_bkt.sv

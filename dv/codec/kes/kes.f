dv/codec/kes/idn_tb_gf.sv
dv/codec/kes/idn_tb_bch_vec.sv
dv/codec/kes/tb_kes.sv

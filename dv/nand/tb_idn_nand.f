-f dv/nand/nand.f
dv/nand/tb_idn_nand.sv

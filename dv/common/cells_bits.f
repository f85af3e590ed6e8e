+incdir+dv/common
dv/common/cells_tb_pkg.sv
dv/common/tb_cells_bits.sv

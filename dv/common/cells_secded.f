+incdir+dv/common
dv/common/cells_tb_pkg.sv
dv/common/cells_secded_pkg.sv
dv/common/tb_cells_secded.sv

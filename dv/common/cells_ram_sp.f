+incdir+dv/common
dv/common/cells_tb_pkg.sv
dv/common/tb_cells_ram_sp_env.sv
dv/common/tb_cells_ram_sp.sv

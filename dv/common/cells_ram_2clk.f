+incdir+dv/common
dv/common/cells_tb_pkg.sv
dv/common/tb_cells_ram_2clk_env.sv
dv/common/tb_cells_ram_2clk.sv

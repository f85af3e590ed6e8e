+incdir+dv/common
dv/common/cells_tb_pkg.sv
dv/common/tb_cells_arb_driver.sv
dv/common/tb_cells_wrr_arb.sv

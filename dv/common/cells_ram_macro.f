// Macro build: arrays above 4,096 bits map to the RAM macros (simulation models here).
+define+IDN_ASAP7_MACROS
+incdir+dv/common
-f dv/common/macro_models/macro_models.f
dv/common/cells_tb_pkg.sv
dv/common/tb_cells_ram_sp_env.sv
dv/common/tb_cells_ram_tp_env.sv
dv/common/tb_cells_fifo_env.sv
dv/common/tb_cells_ram_macro.sv

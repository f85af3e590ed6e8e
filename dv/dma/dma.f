dv/dma/dma_tb_pkg.sv
dv/dma/idn_dma_if.sv
dv/dma/tb_idn_dma.sv
+incdir+dv/dma

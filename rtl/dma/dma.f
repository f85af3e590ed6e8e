rtl/dma/idn_dma_sgl.sv
rtl/dma/idn_dma_prog.sv
rtl/dma/idn_dma_dlv.sv
rtl/dma/idn_dma.sv

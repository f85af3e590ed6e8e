rtl/dma/idn_dma_stop.sv
rtl/dma/idn_dma_sgl.sv
rtl/dma/idn_dma_sec_size.sv
rtl/dma/idn_dma_prog_iss.sv
rtl/dma/idn_dma_prog_sec.sv
rtl/dma/idn_dma_prog_free.sv
rtl/dma/idn_dma_prog_xstr.sv
rtl/dma/idn_dma_prog_xfill.sv
rtl/dma/idn_dma_prog_ent.sv
rtl/dma/idn_dma_prog.sv
rtl/dma/idn_dma_dlv_iss.sv
rtl/dma/idn_dma_dlv_wdat.sv
rtl/dma/idn_dma_dlv_xstr.sv
rtl/dma/idn_dma_dlv.sv
rtl/dma/idn_dma.sv

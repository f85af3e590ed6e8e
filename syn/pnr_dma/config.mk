# Layout, boot configuration: DMA (idn_dma, u_dma).
export DESIGN_NICKNAME = idn_pnr_dma
export DESIGN_NAME = idn_syn_dma
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_dma.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

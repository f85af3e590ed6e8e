# Layout, boot configuration: AXI clock-domain bridge (idn_axi_bridge, u_axi_bridge; both
# clocks).
export DESIGN_NICKNAME = idn_pnr_axi_bridge
export DESIGN_NAME = idn_syn_axi_bridge
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_axi_bridge.sv
export ABC_CLOCK_PERIOD_IN_PS = 2000
# The asynchronous FIFOs keep their storage in flops (the platform has no dual-clock RAM).
export SYNTH_MEMORY_MAX_BITS = 16384
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

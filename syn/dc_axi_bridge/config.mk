# Datacenter configuration: AXI clock-domain bridge (both clocks).
export DESIGN_NICKNAME = idn_dc_axi_bridge
export DESIGN_NAME = idn_syn_axi_bridge
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_axi_bridge.sv
export ABC_CLOCK_PERIOD_IN_PS = 2000
# The asynchronous FIFOs keep their storage in flops (the platform has no dual-clock RAM):
# the R and W FIFOs hold 16 full-width beats, more than the default 4,096-bit limit.
export SYNTH_MEMORY_MAX_BITS = 16384
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

# Datacenter configuration: one NAND channel, sequencer and PHY adapter (idn_chan).
export DESIGN_NICKNAME = idn_dc_chan
export DESIGN_NAME = idn_syn_chan
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_chan.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

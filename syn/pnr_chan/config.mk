# Layout, boot configuration: one channel, sequencer and PHY adapter (idn_chan, g_chan[*]:
# the two instances are the same unit, laid out once).
export DESIGN_NICKNAME = idn_pnr_chan
export DESIGN_NAME = idn_syn_chan
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_chan.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

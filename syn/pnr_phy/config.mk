# Layout, boot configuration: channel part, the PHY adapter (idn_phy, g_chan[*].u_chan.u_phy:
# one per channel, laid out once).
export DESIGN_NICKNAME = idn_pnr_phy
export DESIGN_NAME = idn_syn_phy
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_phy.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

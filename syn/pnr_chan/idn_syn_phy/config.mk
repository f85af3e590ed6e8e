# Layout, boot configuration: block of the hierarchical channel run (syn/pnr_chan), the PHY
# adapter, with the settings of its part run (syn/pnr_phy) and those of a block
# (syn/pnr.mk).
IDN_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../../pnr_phy/config.mk
export DESIGN_NICKNAME = idn_pnr_chan_idn_syn_phy

# Layout, boot configuration: block of the hierarchical channel run (syn/pnr_chan), the
# sequencer, with the settings of its part run (syn/pnr_seq) and those of a block
# (syn/pnr.mk).
IDN_BLOCK = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../../pnr_seq/config.mk
export DESIGN_NICKNAME = idn_pnr_chan_idn_syn_seq

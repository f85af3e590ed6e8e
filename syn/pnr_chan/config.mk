# Layout, boot configuration: one NAND channel (idn_chan, g_chan[*].u_chan: one per channel,
# laid out once) as one hierarchical run. Its parts are blocks (syn/pnr_chan/<block>/
# config.mk): the sequencer and the PHY adapter, each laid out by its part's settings to a
# LEF abstract and timing models; this run places them as macros and lays out the wiring
# between them and the channel's ports.
export DESIGN_NICKNAME = idn_pnr_chan
export DESIGN_NAME = idn_syn_chan
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_chan.sv
BLOCKS = idn_syn_seq idn_syn_phy
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

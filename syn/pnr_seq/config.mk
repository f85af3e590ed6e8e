# Layout, boot configuration: channel part, the sequencer (idn_seq, g_chan[*].u_chan.u_seq:
# one per channel, laid out once).
export DESIGN_NICKNAME = idn_pnr_seq
export DESIGN_NAME = idn_syn_seq
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_seq.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

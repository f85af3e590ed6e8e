# Layout, boot configuration: the XOR engine (idn_xor, u_xor).
export DESIGN_NICKNAME = idn_pnr_xor
export DESIGN_NAME = idn_syn_xor
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_xor.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

# Datacenter configuration: XOR engine (idn_xor, four contexts of one two-plane page).
export DESIGN_NICKNAME = idn_dc_xor
export DESIGN_NAME = idn_syn_xor
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_xor.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

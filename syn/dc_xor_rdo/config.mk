# Datacenter configuration: XOR read-out unit (idn_xor_rdo).
export DESIGN_NICKNAME = idn_dc_xor_rdo
export DESIGN_NAME = idn_syn_xor_rdo
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_xor_rdo.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

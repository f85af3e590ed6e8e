# Datacenter configuration: one key equation solver (idn_kes).
export DESIGN_NICKNAME = idn_dc_kes
export DESIGN_NAME = idn_syn_kes
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_kes.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

# Datacenter configuration: correction and check unit (idn_corr).
export DESIGN_NICKNAME = idn_dc_corr
export DESIGN_NAME = idn_syn_corr
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_corr.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

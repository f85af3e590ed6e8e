# Datacenter configuration: front end (idn_fe).
export DESIGN_NICKNAME = idn_dc_fe
export DESIGN_NAME = idn_syn_fe
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_fe.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

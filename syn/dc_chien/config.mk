# Datacenter configuration: one Chien search engine (idn_chien).
export DESIGN_NICKNAME = idn_dc_chien
export DESIGN_NAME = idn_syn_chien
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_chien.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

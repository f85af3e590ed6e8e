# Datacenter configuration: AXI master with its two read and two write clients.
export DESIGN_NICKNAME = idn_dc_axi_master
export DESIGN_NAME = idn_syn_axi_master
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_axi_master.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

# Layout, boot configuration: AXI master with its two read and two write clients
# (idn_axi_master, u_axi_master).
export DESIGN_NICKNAME = idn_pnr_axi_master
export DESIGN_NAME = idn_syn_axi_master
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_axi_master.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

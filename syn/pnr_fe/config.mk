# Layout, boot configuration: front end (idn_fe, u_fe).
export DESIGN_NICKNAME = idn_pnr_fe
export DESIGN_NAME = idn_syn_fe
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_fe.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

# Layout, boot configuration: front-end part, the completion writer (idn_fe_cpl,
# u_fe.u_cpl).
export DESIGN_NICKNAME = idn_pnr_fe_cpl
export DESIGN_NAME = idn_syn_fe_cpl
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_fe_cpl.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

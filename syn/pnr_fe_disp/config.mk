# Layout, boot configuration: front-end part, the dispatch with its check, regulators, XOR
# part and die credits (idn_fe_disp, u_fe.u_disp).
export DESIGN_NICKNAME = idn_pnr_fe_disp
export DESIGN_NAME = idn_syn_fe_disp
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_fe_disp.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

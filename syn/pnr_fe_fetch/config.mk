# Layout, boot configuration: front-end part, the ring fetch (idn_fe_fetch, u_fe.u_fetch).
export DESIGN_NICKNAME = idn_pnr_fe_fetch
export DESIGN_NAME = idn_syn_fe_fetch
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_fe_fetch.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

# Layout, boot configuration: front-end part, the tag table (idn_fe_tags, u_fe.u_tags).
export DESIGN_NICKNAME = idn_pnr_fe_tags
export DESIGN_NAME = idn_syn_fe_tags
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_fe_tags.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

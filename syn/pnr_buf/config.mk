# Layout, boot configuration: buffer manager (idn_buf, u_buf), banks in fakeram7_128x64
# macros.
export DESIGN_NICKNAME = idn_pnr_buf
export DESIGN_NAME = idn_syn_buf
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_buf.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

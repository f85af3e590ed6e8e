# Layout, boot configuration: register file and interrupts (idn_regs, u_regs).
export DESIGN_NICKNAME = idn_pnr_regs
export DESIGN_NAME = idn_syn_regs
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_regs.sv
include $(dir $(lastword $(MAKEFILE_LIST)))../pnr.mk

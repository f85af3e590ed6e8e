# Datacenter configuration: register file and interrupts (idn_regs).
export DESIGN_NICKNAME = idn_dc_regs
export DESIGN_NAME = idn_regs
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

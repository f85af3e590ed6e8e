# Datacenter configuration: APB4 bridge into the core clock (idn_apb_bridge, both clocks).
export DESIGN_NICKNAME = idn_dc_apb_bridge
export DESIGN_NAME = idn_apb_bridge
export ABC_CLOCK_PERIOD_IN_PS = 2000
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

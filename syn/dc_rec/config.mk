# Datacenter configuration: recovery engine (idn_rec).
export DESIGN_NICKNAME = idn_dc_rec
export DESIGN_NAME = idn_rec
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

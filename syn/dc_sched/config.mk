# Datacenter configuration: die scheduler (idn_sched).
export DESIGN_NICKNAME = idn_dc_sched
export DESIGN_NAME = idn_sched
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

# Datacenter configuration: die scheduler (idn_sched).
export DESIGN_NICKNAME = idn_dc_sched
export DESIGN_NAME = idn_sched
# Flattened, the 32 die engines went to ABC as one netlist, whose delay mapping had not
# finished after 69 minutes; each die engine and its parts are their own modules, so the
# scheduler is mapped module by module (the flow's hierarchical synthesis) and timed as one
# hierarchical netlist.
export SYNTH_HIERARCHICAL = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

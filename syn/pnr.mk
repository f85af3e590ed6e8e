# Idaho-NFC: layout settings of make pnr (stock OpenROAD flow, platform asap7), shared by
# every layout run. A layout run is a folder syn/pnr_<unit> whose config.mk names the unit
# (DESIGN_NICKNAME, DESIGN_NAME, IDN_TOP_FILES and, where the unit has one, the host-clock
# mapping period) and includes this file. Synthesis, sources, corners, macros and the SDC
# (syn/idn.sdc) are those of make synth (syn/flow.mk); this file adds the configuration
# and the layout steps.

# Layout is of the smallest shipped configuration, the boot configuration: the unit tops of
# syn/tops take their CFG and types from idn_syn_pkg, selected here.
IDN_DEFINES = -D IDN_CFG=IDN_CFG_BOOT

include $(dir $(lastword $(MAKEFILE_LIST)))flow.mk

IDN_SYN := $(IDN_ROOT)/syn

# Reset recovery and removal checks: off in the floorplan (cells unplaced, reset nets not
# yet buffered), on in every later step that times the design (syn/pnr_stage.tcl, sourced
# after each step has loaded the design).
export PRE_FLOORPLAN_TCL = $(IDN_SYN)/pnr_stage.tcl
export PRE_GLOBAL_PLACE_TCL = $(IDN_SYN)/pnr_stage.tcl
export PRE_RESIZE_TCL = $(IDN_SYN)/pnr_stage.tcl
export PRE_DETAIL_PLACE_TCL = $(IDN_SYN)/pnr_stage.tcl
export PRE_CTS_TCL = $(IDN_SYN)/pnr_stage.tcl
export PRE_GLOBAL_ROUTE_TCL = $(IDN_SYN)/pnr_stage.tcl
export PRE_DETAIL_ROUTE_TCL = $(IDN_SYN)/pnr_stage.tcl
export PRE_FINAL_REPORT_TCL = $(IDN_SYN)/pnr_stage.tcl
# After the flow's final report: worst setup and hold slack per corner, routing and
# constraint checks, read by syn/pnr.sh.
export POST_FINAL_REPORT_TCL = $(IDN_SYN)/pnr_report.tcl

# The platform ships no layout (GDS) of its macros, only their abstracts: the final stream
# merge keeps every macro, the register files as the RAMs, as an empty cell.
export GDS_ALLOW_EMPTY = (fakeram|fakeregfile).*

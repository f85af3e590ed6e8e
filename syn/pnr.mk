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
# Hold repair (after the clock tree and after global routing) leaves a margin of 10 ps: the
# flow repairs no hold after detailed routing, whose extracted parasitics can take a few
# ps from a path that the repair left at zero. The checks themselves are unchanged.
export HOLD_SLACK_MARGIN ?= 10
# Hold buffers may take up to this share of the instances, in per cent (syn/pnr_stage.tcl
# passes it to every timing repair; OpenROAD's default is 20).
export IDN_HOLD_MAX_BUFFER_PERCENT ?= 100
# After the flow's final report: worst setup and hold slack per corner, routing and
# constraint checks, read by syn/pnr.sh.
export POST_FINAL_REPORT_TCL = $(IDN_SYN)/pnr_report.tcl

# The platform ships no layout (GDS) of its macros, only their abstracts: the final stream
# merge keeps every macro, the register files as the RAMs, as an empty cell.
export GDS_ALLOW_EMPTY = (fakeram|fakeregfile).*

# Hierarchical runs (the stock flow's block mode). A parent run's config.mk names its blocks
# in BLOCKS before including this file; each block is a run of its own in the folder
# syn/<parent run>/<block>/, whose config.mk sets IDN_BLOCK = 1, includes the part's run
# (syn/pnr_<part>/config.mk) and takes the nickname <parent nickname>_<block>, where the
# stock flow looks for it. Each block is laid out to its final report, then to its
# abstract: a LEF view of its routed layout and a Liberty timing model per corner. The
# parent places the blocks as macros and lays out the unit's glue around them.
ifeq ($(IDN_BLOCK),1)
# A block stops routing at M5, the top layer of its power grid (syn/pnr_block_pdn.tcl):
# the parent routes and straps over it from M6. Pins on M4 and M5 (the platform's defaults).
export PDN_TCL = $(IDN_SYN)/pnr_block_pdn.tcl
export MAX_ROUTING_LAYER = M5
endif

ifneq ($(BLOCKS),)
# The parent's synthesis reads the unit's whole RTL and then replaces each laid-out
# sub-module by its block (syn/pnr_blocks.tcl, the flow's canonicalize hook): block
# idn_syn_<part> stands for every instance of module idn_<part>.
export SYNTH_CANONICALIZE_TCL = $(IDN_SYN)/pnr_blocks.tcl
export IDN_PNR_BLOCKS = $(BLOCKS)
# The platform's power grid for a design with blocks has an M5/M6 core ring, about 1.7 um
# wide outside the core (offset and both rings): the margin between core and die is 3 um
# instead of the flow's 1 um.
export CORE_MARGIN = 3
# The blocks' timing models. With CORNERS set, the stock abstract step writes one model per
# corner (<block>_WC.lib, <block>_BC.lib) and no <block>_typ.lib, which the stock Makefile
# would add to the libraries: the list is set here (override: the stock Makefile's addition
# is ignored) with the slow model where the flow reads the WC libraries, the fast model in
# the BC corner.
IDN_BLOCK_RES = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(or $(FLOW_VARIANT),base)
IDN_BLOCK_LIBS = $(foreach b,$(BLOCKS),$(call IDN_BLOCK_RES,$(b))/$(b)_$(1).lib)
override ADDITIONAL_LIBS = $(IDN_MACRO_LIBS) $(call IDN_BLOCK_LIBS,WC)
export ADDITIONAL_LIBS
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(IDN_MACRO_LIBS) $(call IDN_BLOCK_LIBS,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(IDN_MACRO_LIBS) $(call IDN_BLOCK_LIBS,BC)
# The models come with the block's abstract (the stock rule that builds a block ends at its
# LEF view): synthesis, which depends on the libraries, builds the blocks first.
$(foreach b,$(BLOCKS),$(eval $(call IDN_BLOCK_RES,$(b))/$(b)_WC.lib \
  $(call IDN_BLOCK_RES,$(b))/$(b)_BC.lib: $(call IDN_BLOCK_RES,$(b))/$(b).lef))
endif

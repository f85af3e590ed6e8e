# Datacenter configuration: one codec lane, encoder and syndromes (idn_lane).
export DESIGN_NICKNAME = idn_dc_lane
export DESIGN_NAME = idn_syn_lane
IDN_TOP_FILES = syn/tops/idn_syn_pkg.sv syn/tops/idn_syn_lane.sv
# Yosys turns the constant geometry table of the lane (a localparam array indexed by t,
# 128 x 52 bits) into a read-only memory, which it then maps to logic; the limit of the
# flow's memory check is raised above it. No RAM of the unit is left as flops above 4,096
# bits (the RAM wrappers map those to macros).
export SYNTH_MEMORY_MAX_BITS = 8192
# The flow's speed script for ABC (five rounds of structural choice and delay mapping)
# ran over 100 minutes on the flattened XOR matrices of the codec lane without finishing;
# the area script maps them in one round, still against the clock period.
export ABC_AREA = 1
# Flattened, the lane went to ABC as one netlist that grew past 8 GB; each section of the
# cascade and each syndrome transformer is its own module, so the lane is mapped module by
# module (the flow's hierarchical synthesis) and timed as one hierarchical netlist.
export SYNTH_HIERARCHICAL = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

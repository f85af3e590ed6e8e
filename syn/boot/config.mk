# Boot configuration, whole: the shipped top idn_top_boot (both clocks).
export DESIGN_NICKNAME = idn_boot
export DESIGN_NAME = idn_top_boot
IDN_TOP_FILES = rtl/top/idn_top.sv rtl/top/idn_top_flat.sv rtl/top/idn_top_boot.sv
export ABC_CLOCK_PERIOD_IN_PS = 2000
# Yosys turns the constant geometry table of the codec lane (a localparam array indexed by
# t, 128 x 52 bits) into a read-only memory, which it then maps to logic; the limit of the
# flow's memory check is raised above it. No RAM of the design is left as flops above
# 4,096 bits (the RAM wrappers map those to macros).
export SYNTH_MEMORY_MAX_BITS = 8192
# The flow's speed script for ABC (five rounds of structural choice and delay mapping)
# ran over 100 minutes on the flattened XOR matrices of the codec lane without finishing;
# the area script maps them in one round, still against the clock period.
export ABC_AREA = 1
# Flattened, the whole top went to ABC as one netlist (about 6 GB after 45 minutes); it is
# mapped module by module (the flow's hierarchical synthesis) and timed as one hierarchical
# netlist, still whole.
export SYNTH_HIERARCHICAL = 1
include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

# Idaho-NFC: settings of the stock OpenROAD flow (platform asap7) shared by every run under
# syn/. Each run's config.mk sets DESIGN_NICKNAME, DESIGN_NAME and IDN_TOP_FILES (its top
# files after the RTL list) and includes this file. Used by make synth (syn/synth.sh) and,
# through syn/pnr.mk, by make pnr.

# Repository root: the parent of the folder of this file.
IDN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7

# Sources: every file of rtl/rtl.f (nested -f lists expanded, +incdir lines dropped: the
# include folders follow), then the run's top files.
IDN_RTL := $(shell cd $(IDN_ROOT) && awk 'function rd(f, l, a, n) { \
  while ((getline l < f) > 0) { sub(/\/\/.*/, "", l); n = split(l, a); \
  if (n == 0) continue; if (a[1] == "-f") rd(a[2]); else if (a[1] !~ /^\+/) print a[1] } \
  close(f) } BEGIN { rd("rtl/rtl.f") }')
export VERILOG_FILES = $(addprefix $(IDN_ROOT)/,$(IDN_RTL) $(IDN_TOP_FILES))
export VERILOG_INCLUDE_DIRS = $(IDN_ROOT)/rtl/common $(IDN_ROOT)/rtl/codec/tables
# RAM arrays over 4,096 bits map to the platform's macros through idn_ram_sp / idn_ram_tp.
export VERILOG_DEFINES = -D IDN_ASAP7_MACROS $(IDN_DEFINES)
export SDC_FILE = $(IDN_ROOT)/syn/idn.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The mapping targets the core clock; runs with the host clock set the host period.
export ABC_CLOCK_PERIOD_IN_PS ?= 2500

# Macros the RAM wrappers map to in both shipped configurations: the buffer banks
# (idn_ram_sp) to fakeram7_128x64; the two-port tables of the front end, scheduler and
# recovery engine (idn_ram_tp) to fakeregfile_128x64 and fakeregfile_32x46; the correction
# unit's error-word queues (idn_ram_tp) to fakeregfile_64x64.
IDN_MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 \
  fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(IDN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
IDN_MACRO_LIBS = $(foreach m,$(IDN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LIBS = $(IDN_MACRO_LIBS)

# Slow corner for synthesis and timing; both corners for the layout.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders map through the generic techmap (no platform adder cells).
export ADDER_MAP_FILE :=

# Floorplan and placement (layout runs only).
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Idaho-NFC build: lint, test, elab. Every target fails when a tool is missing.
SHELL      := /bin/bash
CONFIGS    := DATACENTER BOOT
BUILD      := build
JOBS       ?= $(shell nproc)
RTL_F      := rtl/rtl.f
TOP_F      := rtl/top/top.f
LINT_TOPS  := $(shell sed -e 's/\#.*//' lint/tops.txt)
# The shipped tops, one per configuration, with flat ports.
SHIP_TOPS  := idn_top_datacenter idn_top_boot
SV_SOURCES := $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)

.PHONY: all lint lint-verilator lint-slang lint-format format test test-long elab formal \
        vectors clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

# Verilator -Wall and slang on every lint top in both shipped configurations.
lint-verilator:
	@command -v verilator >/dev/null || { echo "verilator not found"; exit 1; }
	@set -e; for cfg in $(CONFIGS); do for top in $(LINT_TOPS); do \
	  echo "verilator lint: $$top ($$cfg)"; \
	  verilator --lint-only -Wall -Irtl/common lint/verilator.vlt -f $(RTL_F) \
	    lint/harness/$$top.sv +define+IDN_CFG=IDN_CFG_$$cfg --top-module $$top; \
	done; done
	@set -e; for top in $(SHIP_TOPS); do \
	  echo "verilator lint: $$top"; \
	  verilator --lint-only -Wall -Irtl/common lint/verilator.vlt -f $(RTL_F) -f $(TOP_F) \
	    --top-module $$top; \
	done

lint-slang:
	@command -v slang >/dev/null || { echo "slang not found"; exit 1; }
	@set -e; for cfg in $(CONFIGS); do for top in $(LINT_TOPS); do \
	  echo "slang: $$top ($$cfg)"; \
	  slang -q -Irtl/common -f $(RTL_F) lint/harness/$$top.sv -DIDN_CFG=IDN_CFG_$$cfg \
	    --top $$top; \
	done; done
	@set -e; for top in $(SHIP_TOPS); do \
	  echo "slang: $$top"; \
	  slang -q -Irtl/common -f $(RTL_F) -f $(TOP_F) --top $$top; \
	done

lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "verible not found"; exit 1; }
	@verible-verilog-format --flagfile=lint/verible_format.flags --inplace --verify $(SV_SOURCES)
	@echo "verible format: $(words $(SV_SOURCES)) files checked"

format:
	verible-verilog-format --flagfile=lint/verible_format.flags --inplace $(SV_SOURCES)

# Self-checking unit and top-level tests listed in dv/tests.txt.
test:
	@bash dv/scripts/run_tests.sh dv/tests.txt $(BUILD)/sim $(JOBS)

# The long datacenter top-level tests (not part of CI: see dv/tests_long.txt).
test-long:
	@bash dv/scripts/run_tests.sh dv/tests_long.txt $(BUILD)/sim_long $(JOBS)

# Yosys reads the whole design per lint top and configuration: no latch, no combinational
# loop, no undriven or multiply driven net.
elab:
	@command -v yosys >/dev/null || { echo "yosys not found"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@set -e; for cfg in $(CONFIGS); do for top in $(LINT_TOPS); do \
	  echo "yosys elab: $$top ($$cfg)"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$top.$$cfg.log -p " \
	    read_slang -Irtl/common -f $(RTL_F) lint/harness/$$top.sv \
	      -DIDN_CFG=IDN_CFG_$$cfg -DSYNTHESIS --top $$top; \
	    hierarchy -check -top $$top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" || { echo "elab failed: $$top ($$cfg)"; exit 1; }; \
	done; done
	@set -e; for top in $(SHIP_TOPS); do \
	  echo "yosys elab: $$top"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$top.log -p " \
	    read_slang -Irtl/common -f $(RTL_F) -f $(TOP_F) -DSYNTHESIS --top $$top; \
	    hierarchy -check -top $$top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert" || { echo "elab failed: $$top"; exit 1; }; \
	done

# Proofs of the common FIFO, arbiter and credit counter (SymbiYosys); not part of CI yet.
formal:
	@bash dv/formal/run_formal.sh $(BUILD)/formal

# Fixed-seed BCH vectors from the galois reference (committed in dv/tests/cases).
vectors:
	python3 dv/codec/gen_vectors.py dv/tests/cases

clean:
	rm -rf $(BUILD)

# ============================================================================
# Makefile : lint, elaboration, tests and synthesis of Sirsa-DEMOD
# ============================================================================

SHELL     := /bin/bash
VERILATOR ?= verilator
YOSYS     ?= yosys
SLANG     ?= slang
BUILD     ?= build
TOP       := sir_demod
RTL_F     := rtl/sir_demod.f
SVA       := $(sort $(wildcard dv/sva/*.sv))
UNITS     := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/files.f))))

SIM_FLAGS := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique +incdir+rtl/common
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

export TMPDIR := /tmp

.PHONY: all lint elab test unit synth mutants clean $(addprefix unit-,$(UNITS))

all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -q -f $(RTL_F) --top $(TOP)

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab.log syn/elab.ys

# ----------------------------------------------------------------------------
# Unit tests
# ----------------------------------------------------------------------------
unit: $(addprefix unit-,$(UNITS))

unit-build-%:
	mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  --Mdir $(BUILD)/unit-$* -o sim > $(BUILD)/unit-$*/build.log 2>&1 \
	  || (tail -40 $(BUILD)/unit-$*/build.log; exit 1)

unit-%: unit-build-%
	cd dv/unit/$* && $(abspath $(BUILD))/unit-$*/sim $(RUN_FLAGS)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
-include dv/tb/top.mk

test: unit test-top

# ----------------------------------------------------------------------------
# Planted faults
# ----------------------------------------------------------------------------
mutants:
	python3 dv/mutants/mutants.py run --jobs 4

clean:
	rm -rf $(BUILD)

# ============================================================================
# top.mk : top-level Verilator suite and model self-tests
# ============================================================================

TOP_DIR   := $(BUILD)/top
TOP_CPP   := $(abspath $(wildcard dv/tb/*.cpp) $(filter-out %model_selftest.cpp,$(wildcard dv/model/*.cpp)))
TOP_INC   := -I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath sw)
TOP_JOBS  ?= 2
TOP_TESTS ?= all
TOP_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -j 2 \
             -Wno-fatal -Wno-lint -Wno-style --top-module sir_demod +incdir+rtl/common \
             -CFLAGS "-std=c++17 $(TOP_INC)" -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"

.PHONY: test-top test-model cycle-slips

test-top:
	mkdir -p $(TOP_DIR)/logs
	$(VERILATOR) $(TOP_FLAGS) -f rtl/sir_demod.f $(wildcard dv/sva/*.sv) $(TOP_CPP) --Mdir $(TOP_DIR) -o sim \
	  > $(TOP_DIR)/build.log 2>&1 || (tail -40 $(TOP_DIR)/build.log; exit 1)
	SIR_ROOT=$(CURDIR) $(TOP_DIR)/sim --jobs $(TOP_JOBS) --logs $(TOP_DIR)/logs \
	  --known dv/tests/known_issues.txt $(TOP_TESTS) \
	  +verilator+rand+reset+2 +verilator+seed+7

test-model:
	mkdir -p $(BUILD)/model
	$(CXX) -std=c++17 -O2 -Wall -Idv/model -o $(BUILD)/model/selftest $(wildcard dv/model/*.cpp)
	$(BUILD)/model/selftest

# 10^6 symbols of 8PSK, about ten minutes, outside CI
cycle-slips:
	$(MAKE) test-top TOP_TESTS=top_cycle_slip_8psk

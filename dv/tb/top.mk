# ============================================================================
# top.mk : top-level Verilator suite and model self-tests
# ============================================================================

TOP_DIR   := $(BUILD)/top
TOP_CPP   := $(abspath $(wildcard dv/tb/*.cpp) $(filter-out %model_selftest.cpp,$(wildcard dv/model/*.cpp)))
TOP_INC   := -I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath sw)
TOP_JOBS  ?= 2
TOP_TESTS ?= all

# TOP_COV instruments the top level, so that the one build and run of make
# test also feeds make coverage. "user" collects the cover points of the bound
# checkers. "line" adds line and branch coverage, which makes the suite about
# 2.6 times slower, so make test leaves it out and the merged figure is taken
# with make coverage TOP_COV=line outside CI. Every model writes its own file
# into TOP_COV_DIR when it ends.
TOP_COV     ?= user
TOP_COV_DIR  = $(TOP_DIR)/coverage

TOP_FLAGS  = --cc --exe --build --assert --x-assign unique --x-initial unique -j $(TOP_JOBS) \
             -Wno-fatal -Wno-lint -Wno-style --top-module sir_demod +incdir+rtl/common \
             $(if $(TOP_COV),$(if $(filter line,$(TOP_COV)),--coverage-line) --coverage-user \
               $(abspath dv/coverage/top_coverage.vlt)) \
             -CFLAGS "-std=c++17 $(TOP_INC)" -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"

.PHONY: test-top test-model cycle-slips

test-top:
	mkdir -p $(TOP_DIR)/logs
	rm -rf $(TOP_COV_DIR)
	$(if $(TOP_COV),mkdir -p $(TOP_COV_DIR))
	$(VERILATOR) $(TOP_FLAGS) -f rtl/sir_demod.f $(wildcard dv/sva/*.sv) $(TOP_CPP) --Mdir $(TOP_DIR) -o sim \
	  > $(TOP_DIR)/build.log 2>&1 || (tail -40 $(TOP_DIR)/build.log; exit 1)
	SIR_ROOT=$(CURDIR) $(if $(TOP_COV),SIR_COV_DIR=$(abspath $(TOP_COV_DIR))) \
	  $(TOP_DIR)/sim --jobs $(TOP_JOBS) --logs $(TOP_DIR)/logs \
	  --known dv/tests/known_issues.txt --durations dv/tests/durations.txt $(TOP_TESTS) \
	  +verilator+rand+reset+2 +verilator+seed+7

test-model:
	mkdir -p $(BUILD)/model
	$(CXX) -std=c++17 -O2 -Wall -Idv/model -o $(BUILD)/model/selftest $(wildcard dv/model/*.cpp)
	$(BUILD)/model/selftest

# 10^6 symbols of 8PSK, about 13 minutes, outside CI
cycle-slips:
	$(MAKE) test-top TOP_TESTS=top_cycle_slip_8psk
# ----------------------------------------------------------------------------
# Probes and long runs outside CI
# ----------------------------------------------------------------------------
TOP_LOG    = $(TOP_DIR)/logs/$(1).log
TOP_RESULT = grep '^  result:' $(call TOP_LOG,$(1))

# LONG_JOBS is the job count of the long runs with many trials or child runs
LONG_JOBS ?= 3

.PHONY: probe-full-plan full-plan leo-drift noise-search-long acq-trials header-error-rate impl-loss

# The bound checkers print the probe lines at the end of the shared run, which
# the test logs between its "-- shared run" and first "-- alone run" markers.
probe-full-plan:
	$(MAKE) --no-print-directory test-top TOP_TESTS="top_multi_full_plan +sir_probe" TOP_JOBS=$(LONG_JOBS)
	awk '/^  -- shared run$$/ {on = 1; next} /^  -- alone run/ {on = 0} on && /SIR_PROBE/' \
	  $(call TOP_LOG,top_multi_full_plan) | sed 's/^.*SIR_PROBE/SIR_PROBE/' > $(TOP_DIR)/probe-full-plan.txt
	cat $(TOP_DIR)/probe-full-plan.txt
	grep -Eq '^SIR_PROBE engine busy_clocks=[0-9]+ outputs=[0-9]+ outputs_per_busy_clock=[0-9.]+' \
	  $(TOP_DIR)/probe-full-plan.txt || { echo "FAIL probe-full-plan: no engine line"; exit 1; }
	for unit in inbuf squeue; do for k in $$(seq 0 15); do \
	  grep -Eq "^SIR_PROBE $$unit carrier=$$k deepest=[0-9]+ size=[0-9]+" $(TOP_DIR)/probe-full-plan.txt \
	    || { echo "FAIL probe-full-plan: no $$unit line for carrier $$k"; exit 1; }; done; done

# make test runs the subsets top_multi_full_plan_subset and
# top_impair_leo_drift_short of these two
full-plan:
	$(MAKE) --no-print-directory test-top TOP_TESTS=top_multi_full_plan TOP_JOBS=$(LONG_JOBS)

leo-drift:
	$(MAKE) --no-print-directory test-top TOP_TESTS=top_impair_leo_drift

noise-search-long:
	$(MAKE) --no-print-directory test-top TOP_TESTS=top_noise_only_search_long; \
	  rc=$$?; $(call TOP_RESULT,top_noise_only_search_long); exit $$rc

acq-trials:
	$(MAKE) --no-print-directory test-top TOP_TESTS=top_acq_trials TOP_JOBS=$(LONG_JOBS); \
	  rc=$$?; $(call TOP_RESULT,top_acq_trials); exit $$rc

header-error-rate:
	$(MAKE) --no-print-directory test-top TOP_TESTS=top_header_error_rate TOP_JOBS=$(LONG_JOBS); \
	  rc=$$?; $(call TOP_RESULT,top_header_error_rate); exit $$rc

# Implementation-loss target, six seeds of about 10^6 bits a point. The
# target fails on a missed point also when its test is listed as a known issue.
IMPL_LOSS_TESTS := top_impl_loss_target_qpsk top_impl_loss_target_8psk \
                   top_impl_loss_target_qpsk_rolloff_0p05 top_impl_loss_target_8psk_rolloff_0p05 \
                   top_impl_loss_target_8psk_rms125 top_impl_loss_target_8psk_rms250

impl-loss:
	$(MAKE) --no-print-directory test-top TOP_TESTS="$(IMPL_LOSS_TESTS)" TOP_JOBS=$(LONG_JOBS); \
	  rc=$$?; for t in $(IMPL_LOSS_TESTS); do \
	    $(call TOP_RESULT,$$t) || { echo "FAIL impl-loss: $$t printed no result"; rc=1; }; \
	    ! grep -q '^  result:.*target missed' $(call TOP_LOG,$$t) || rc=1; done; exit $$rc

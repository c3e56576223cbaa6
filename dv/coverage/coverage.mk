# ============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# ============================================================================

COV_DIR     = $(BUILD)/coverage
COV_JOBS    ?= 2
COV_TARGET  ?= 90
COV_UNITS   ?= $(UNITS)
COV_FLAGS   = $(subst -j 2,-j $(COV_JOBS),$(SIM_FLAGS)) --coverage-line --coverage-user

# Set COV_TOP=1 to add the top-level suite once it passes. The harness must
# then write one coverage file per test into $(COV_DIR)/top/dat.
COV_TOP       ?=
COV_TOP_TESTS ?= all

.PHONY: coverage coverage-units coverage-top coverage-report \
        $(addprefix coverage-unit-,$(COV_UNITS))

coverage: coverage-report

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
# A failing build or test is recorded and the remaining units still run, so
# that the report is complete. The report then fails the target. Units build
# and run in parallel under make -j.
coverage-units: $(addprefix coverage-unit-,$(COV_UNITS))

$(addprefix coverage-unit-,$(COV_UNITS)): coverage-unit-%:
	@d=$(abspath $(COV_DIR))/unit/$*; rm -rf $$d; mkdir -p $$d; \
	echo "coverage: building $*"; \
	if ! $(VERILATOR) $(COV_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	     --Mdir $$d -o sim > $$d/build.log 2>&1; then \
	  echo "build" > $$d/failed; tail -20 $$d/build.log; exit 0; \
	fi; \
	echo "coverage: running $*"; \
	if ! (cd dv/unit/$* && $$d/sim $(RUN_FLAGS) \
	     +verilator+coverage+file+$$d/coverage.dat > $$d/run.log 2>&1); then \
	  echo "test" > $$d/failed; tail -20 $$d/run.log; \
	fi; \
	tail -1 $$d/run.log | sed "s/^/coverage: $*: /"

# ----------------------------------------------------------------------------
# Top-level suite
# ----------------------------------------------------------------------------
coverage-top:
	rm -rf $(COV_DIR)/top
	mkdir -p $(COV_DIR)/top/logs $(COV_DIR)/top/dat
	$(VERILATOR) $(subst -j $(TOP_JOBS),-j $(COV_JOBS),$(TOP_FLAGS)) --coverage-line --coverage-user \
	  -f rtl/sir_demod.f $(wildcard dv/sva/*.sv) $(TOP_CPP) --Mdir $(COV_DIR)/top -o sim \
	  > $(COV_DIR)/top/build.log 2>&1 || (tail -40 $(COV_DIR)/top/build.log; exit 1)
	SIR_ROOT=$(CURDIR) SIR_COV_DIR=$(abspath $(COV_DIR))/top/dat $(COV_DIR)/top/sim \
	  --jobs $(COV_JOBS) --logs $(COV_DIR)/top/logs $(COV_TOP_TESTS) \
	  +verilator+rand+reset+2 +verilator+seed+7 || echo "test" > $(COV_DIR)/top/failed

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
coverage-report: coverage-units $(if $(COV_TOP),coverage-top)
	verilator_coverage --write $(COV_DIR)/merged.dat \
	  $(wildcard $(COV_DIR)/unit/*/coverage.dat) $(wildcard $(COV_DIR)/top/dat/*.dat)
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	python3 dv/coverage/cov_report.py --info $(COV_DIR)/merged.info --data $(COV_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
	  --runs $(COV_DIR) --units "$(COV_UNITS)" $(if $(COV_TOP),--top) \
	  | tee $(COV_DIR)/report.txt; exit $${PIPESTATUS[0]}

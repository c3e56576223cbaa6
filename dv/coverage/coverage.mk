# ============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# ============================================================================

COV_DIR     = $(BUILD)/coverage
COV_JOBS    ?= 2
COV_TARGET  ?= 90

# Set COV_TOP=1 to add the top-level suite once it passes. The harness must
# then write one coverage file per test into $(COV_DIR)/top/dat.
COV_TOP       ?=
COV_TOP_TESTS ?= all

.PHONY: coverage coverage-units coverage-top coverage-report

coverage: coverage-report

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------
# The unit testbenches of make test are built with coverage (UNIT_COV), so
# the report reads the data of their runs and builds nothing of its own.
coverage-units: unit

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
	mkdir -p $(COV_DIR)
	verilator_coverage --write $(COV_DIR)/merged.dat \
	  $(wildcard $(BUILD)/unit-*/coverage.dat) $(wildcard $(COV_DIR)/top/dat/*.dat)
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	python3 dv/coverage/cov_report.py --info $(COV_DIR)/merged.info --data $(COV_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
	  --runs $(COV_DIR) $(if $(COV_TOP),--top) \
	  | tee $(COV_DIR)/report.txt; exit $${PIPESTATUS[0]}

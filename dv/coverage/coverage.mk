# ============================================================================
# coverage.mk : line, branch and cover-point coverage of the RTL
# ============================================================================

COV_DIR    = $(BUILD)/coverage
COV_TARGET ?= 90
COV_UNITS  ?= $(UNITS)

.PHONY: coverage coverage-report

coverage: coverage-report

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
# The unit testbenches (UNIT_COV) and the top level (TOP_COV) of make test are
# built with coverage, so the report reads the files of their runs and builds
# nothing of its own. COV_UNITS and TOP_TESTS select a subset, every unit and
# every top-level test by default. A unit file that is missing stops the merge,
# and a run without top-level files fails the report.
coverage-report: $(addprefix unit-,$(COV_UNITS)) test-top
	mkdir -p $(COV_DIR)
	verilator_coverage --write $(COV_DIR)/merged.dat \
	  $(foreach u,$(COV_UNITS),$(BUILD)/unit-$(u)/coverage.dat) $(wildcard $(TOP_COV_DIR)/*.dat)
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	python3 dv/coverage/cov_report.py --info $(COV_DIR)/merged.info --data $(COV_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --target $(COV_TARGET) \
	  --known dv/tests/known_issues.txt --checkers dv/sva \
	  --units $(foreach u,$(COV_UNITS),$(BUILD)/unit-$(u)/coverage.dat) \
	  --top $(TOP_COV_DIR) \
	  | tee $(COV_DIR)/report.txt; exit $${PIPESTATUS[0]}

# ============================================================================
# rf_stats.mk : statistics counters
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_rf_stats

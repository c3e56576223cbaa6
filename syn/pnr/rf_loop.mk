# ============================================================================
# rf_loop.mk : loop and header status with snapshot
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_rf_loop

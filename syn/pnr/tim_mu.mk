# ============================================================================
# tim_mu.mk : fractional interval with its reciprocal
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_timing_mu

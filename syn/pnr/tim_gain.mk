# ============================================================================
# tim_gain.mk : timing-loop gain
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_timing_gain

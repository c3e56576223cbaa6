# ============================================================================
# tim_farrow.mk : Farrow interpolator of one rail
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_timing_farrow

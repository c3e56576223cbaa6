# ============================================================================
# fe_halfband.mk : half-band filter with its MAC
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_halfband

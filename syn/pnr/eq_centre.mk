# ============================================================================
# eq_centre.mk : equalizer centre tracking
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_eq_centre

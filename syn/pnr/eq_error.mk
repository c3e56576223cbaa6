# ============================================================================
# eq_error.mk : equalizer error with derotation and slicer
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_eq_error

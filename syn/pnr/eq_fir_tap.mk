# ============================================================================
# eq_fir_tap.mk : one equalizer FIR multiplier slot
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_eq_fir_tap

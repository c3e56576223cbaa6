# ============================================================================
# eq_fir.mk : equalizer FIR without its multiplier slots
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_eq_fir
export SIR_PNR_EVERT = *.u_tap

# ============================================================================
# eq_top.mk : equalizer with its RAMs, without the FIR, tap update and error
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_equalizer
export SIR_PNR_EVERT = u_fir u_tapupd u_error

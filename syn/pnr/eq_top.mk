# ============================================================================
# eq_top.mk : equalizer with its RAMs, without its FIR, update, error, centre
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_equalizer
export SIR_PNR_EVERT = u_fir u_tapupd u_error u_centre

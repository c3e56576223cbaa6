# ============================================================================
# eq_tapupd.mk : equalizer tap update without its slots
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_eq_tapupd
export SIR_PNR_EVERT = *.u_slot

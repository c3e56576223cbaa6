# ============================================================================
# eq_tapupd.mk : equalizer tap update
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_eq_tapupd

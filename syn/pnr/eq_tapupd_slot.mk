# ============================================================================
# eq_tapupd_slot.mk : one equalizer tap update slot
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_eq_tapupd_slot

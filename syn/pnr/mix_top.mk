# ============================================================================
# mix_top.mk : mixer bank without its sixteen lanes
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_mixer_bank
export SIR_PNR_EVERT = g_lane*

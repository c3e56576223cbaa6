# ============================================================================
# cic_top.mk : CIC bank without its sixteen lanes
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_cic_bank
export SIR_PNR_EVERT = g_lane*

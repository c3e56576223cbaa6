# ============================================================================
# cr_top.mk : carrier recovery without its blend and derotator
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_carrier_rec
export SIR_PNR_EVERT = u_blend u_derotate

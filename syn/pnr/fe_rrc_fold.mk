# ============================================================================
# fe_rrc_fold.mk : RRC filter fold without its window and pre-adds
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

# The parameter of the RRC filter's instance (SIR_FE_RRC_TAPS taps).
export DESIGN_NAME        = sir_fe_fold
export VERILOG_TOP_PARAMS = N 127
export SIR_PNR_EVERT      = u_window *.u_pre

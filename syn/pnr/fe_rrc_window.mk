# ============================================================================
# fe_rrc_window.mk : RRC filter delay line
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fe_fold_window
export VERILOG_TOP_PARAMS = N 127

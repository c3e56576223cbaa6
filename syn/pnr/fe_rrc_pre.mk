# ============================================================================
# fe_rrc_pre.mk : RRC filter pre-add of one lane
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fe_fold_pre
export VERILOG_TOP_PARAMS = N 127

# ============================================================================
# rf_top.mk : register file with APB decode and settings
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_regfile
export SIR_PNR_EVERT = u_plan u_stats u_loop

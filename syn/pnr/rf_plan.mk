# ============================================================================
# rf_plan.mk : channel-plan check with its rate table
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_rf_plan

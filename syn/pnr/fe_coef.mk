# ============================================================================
# fe_coef.mk : filter-engine coefficient store
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_coef

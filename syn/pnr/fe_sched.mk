# ============================================================================
# fe_sched.mk : filter-engine scheduler
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_sched

# ============================================================================
# fe_comp.mk : compensation filter with its fold and MAC
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_comp

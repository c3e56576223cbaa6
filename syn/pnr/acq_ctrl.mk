# ============================================================================
# acq_ctrl.mk : acquisition controller, whole unit
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_acq_ctrl

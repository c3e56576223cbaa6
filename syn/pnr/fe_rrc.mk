# ============================================================================
# fe_rrc.mk : RRC filter without its fold and MAC
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_rrc
export SIR_PNR_EVERT = u_fold u_mac

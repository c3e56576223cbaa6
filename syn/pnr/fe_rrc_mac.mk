# ============================================================================
# fe_rrc_mac.mk : RRC filter with its MAC, without its fold
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_rrc
export SIR_PNR_EVERT = u_fold

# The RRC's own logic is also in fe_rrc. It is kept here so that the MAC
# gets the parameters of its instance.

# ============================================================================
# fe_mac_part.mk : one MAC part, eight products and their subtree
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

# The defaults are the part of the RRC filter, which has 16 of them.
export DESIGN_NAME   = sir_fe_mac_part

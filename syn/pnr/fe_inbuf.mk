# ============================================================================
# fe_inbuf.mk : filter-engine input buffer
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_inbuf

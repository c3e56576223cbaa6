# ============================================================================
# cic_lane.mk : one CIC lane with its integrators and pair FIFO
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_cic

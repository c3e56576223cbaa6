# ============================================================================
# tim_loop.mk : timing detector, normalization and PI filter
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_timing_loop

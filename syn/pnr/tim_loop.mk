# ============================================================================
# tim_loop.mk : timing-loop filter and NCO
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_timing_loop

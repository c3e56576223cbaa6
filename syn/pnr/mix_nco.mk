# ============================================================================
# mix_nco.mk : NCO of one mixer lane with its quarter-wave tables
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_nco

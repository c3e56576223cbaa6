# ============================================================================
# mix_cmul.mk : complex multiplier of one mixer lane
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_cmul

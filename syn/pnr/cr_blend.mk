# ============================================================================
# cr_blend.mk : carrier-recovery pilot and SOF phase blend
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_cr_blend

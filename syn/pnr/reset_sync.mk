# ============================================================================
# reset_sync.mk : reset synchronizer of the top level
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_reset_sync

# Two flops, so the die is set by size rather than by utilization, and the
# utilization of the shared config is cleared.
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 15 15
export CORE_AREA = 1 1 14 14

# ============================================================================
# fs_derot.mk : frame-sync store read and CORDIC derotation
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_derot

# ============================================================================
# fs_corr.mk : frame-sync correlator
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_corr

# ============================================================================
# fs_corr_window.mk : frame-sync correlator history and lag groups
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_corr_window

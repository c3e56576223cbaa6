# ============================================================================
# fs_corr_detect.mk : frame-sync correlator noise estimate and threshold
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_corr_detect

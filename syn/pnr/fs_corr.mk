# ============================================================================
# fs_corr.mk : frame-sync correlator front without window and detector
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_corr
export SIR_PNR_EVERT = u_window u_detect

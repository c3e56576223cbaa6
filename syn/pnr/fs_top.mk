# ============================================================================
# fs_top.mk : frame synchronizer with header path and flywheel
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_frame_sync
export SIR_PNR_EVERT = u_corr u_est

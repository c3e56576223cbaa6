# ============================================================================
# fs_est.mk : frame-sync estimator with retune, without its lanes
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_est
export SIR_PNR_EVERT = g_lane*

# ============================================================================
# fs_lane.mk : frame-sync estimator lane 0 with MAC, lag and sequencer
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_lane
export SIR_PNR_EVERT = u_jobs u_derot
export SIR_PNR_INSTANCE = */g_lane_0__u_lane

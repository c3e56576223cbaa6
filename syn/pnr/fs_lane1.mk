# ============================================================================
# fs_lane1.mk : frame-sync estimator lane 1 with MAC, lag and sequencer
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fs_lane
export SIR_PNR_EVERT      = u_jobs u_derot
export SIR_PNR_INSTANCE   = */g_lane_1__u_lane
export VERILOG_TOP_PARAMS = LANE 1

# ============================================================================
# fs_jobs1.mk : frame-sync job slots of estimator lane 1
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fs_jobs
export SIR_PNR_INSTANCE   = */g_lane_1__u_lane/u_jobs
export VERILOG_TOP_PARAMS = LANE 1

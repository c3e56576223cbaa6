# ============================================================================
# fs_jobs.mk : frame-sync job slots and grants of lane 0
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fs_jobs
export SIR_PNR_INSTANCE = */g_lane_0__u_lane/u_jobs

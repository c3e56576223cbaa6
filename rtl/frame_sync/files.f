+incdir+rtl/frame_sync
rtl/frame_sync/sir_cordic.v
rtl/frame_sync/sir_fs_corr_window.v
rtl/frame_sync/sir_fs_corr_detect.v
rtl/frame_sync/sir_fs_corr.v
rtl/frame_sync/sir_fs_mac.v
rtl/frame_sync/sir_fs_norm.v
rtl/frame_sync/sir_fs_slot.v
rtl/frame_sync/sir_fs_jobs.v
rtl/frame_sync/sir_fs_seq.v
rtl/frame_sync/sir_fs_derot.v
rtl/frame_sync/sir_fs_lag.v
rtl/frame_sync/sir_fs_retune.v
rtl/frame_sync/sir_fs_lane.v
rtl/frame_sync/sir_fs_est.v
rtl/frame_sync/sir_fs_hdr.v
rtl/frame_sync/sir_fs_cursor.v
rtl/frame_sync/sir_fs_lock.v
rtl/frame_sync/sir_fs_annotate.v
rtl/frame_sync/sir_fs_fly.v
rtl/frame_sync/sir_frame_sync.v

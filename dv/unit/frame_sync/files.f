+incdir+rtl/common
+incdir+dv/unit/frame_sync
rtl/common/sir_ram_1r1w.v
-f rtl/frame_sync/files.f
dv/sva/sir_frame_sync_sva.sv
dv/sva/sir_fs_est_sva.sv
dv/sva/sir_fs_slot_sva.sv
dv/sva/sir_fs_hdr_sva.sv
dv/sva/sir_fs_retune_sva.sv
dv/sva/sir_fs_fly_sva.sv
dv/sva/sir_fs_trace.sv
dv/unit/frame_sync/sir_fs_mac_norm_sva.sv
dv/unit/frame_sync/sir_fs_bar_free_sva.sv
dv/unit/frame_sync/tb_frame_sync.sv

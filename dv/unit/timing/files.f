+incdir+rtl/common
rtl/common/sir_mode_pending.v
-f rtl/timing/files.f
dv/sva/sir_timing_sva.sv
dv/sva/sir_timing_gain_sva.sv
dv/sva/sir_mode_pending_sva.sv
dv/unit/timing/tb_timing.sv

+incdir+rtl/common
-f rtl/timing/files.f
dv/sva/sir_timing_sva.sv
dv/sva/sir_timing_gain_sva.sv
dv/unit/timing/tb_timing.sv

+incdir+rtl/common
-f rtl/common/files.f
-f rtl/filter/files.f
dv/sva/sir_fe_inbuf_sva.sv
dv/sva/sir_fe_sched_sva.sv
dv/sva/sir_fe_ctx_sva.sv
dv/sva/sir_fe_coef_sva.sv
dv/sva/sir_fe_rrc_sva.sv
dv/sva/sir_filter_engine_sva.sv
dv/unit/filter/sir_fe_ref_pkg.sv
dv/unit/filter/tb_filter.sv

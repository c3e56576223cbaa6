+incdir+rtl/filter
rtl/filter/sir_fe_mac_part.v
rtl/filter/sir_fe_mac.v
rtl/filter/sir_fe_fold_window.v
rtl/filter/sir_fe_fold_pre.v
rtl/filter/sir_fe_fold.v
rtl/filter/sir_fe_ctx.v
rtl/filter/sir_fe_halfband.v
rtl/filter/sir_fe_comp.v
rtl/filter/sir_fe_rrc.v
rtl/filter/sir_fe_coef.v
rtl/filter/sir_fe_inbuf.v
rtl/filter/sir_fe_mode.v
rtl/filter/sir_fe_sched.v
rtl/filter/sir_filter_engine.v

+incdir+rtl/regfile
rtl/regfile/sir_rf_rate_rom.v
rtl/regfile/sir_rf_sps_rom.v
rtl/regfile/sir_rf_plan.v
rtl/regfile/sir_rf_stats.v
rtl/regfile/sir_rf_loop.v
rtl/regfile/sir_regfile.v

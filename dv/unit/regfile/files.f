+incdir+rtl/common
-f rtl/regfile/files.f
dv/sva/sir_regfile_sva.sv
dv/sva/sir_rf_loop_sva.sv
dv/unit/regfile/tb_regfile.sv

+incdir+rtl/common
rtl/common/sir_ram_1r1w.v
rtl/regfile/sir_rf_rate_rom.v
rtl/regfile/sir_rf_sps_rom.v
-f rtl/acq/files.f
dv/sva/sir_acq_ctrl_sva.sv
dv/sva/sir_acq_issue_formal_sva.sv
dv/unit/acq/tb_acq.sv

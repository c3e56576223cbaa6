+incdir+rtl/common
rtl/common/sir_ram_1r1w.v
rtl/common/sir_mode_pending.v
-f rtl/carrier/files.f
dv/sva/sir_carrier_rec_sva.sv
dv/sva/sir_mode_pending_sva.sv
dv/unit/carrier/tb_carrier.sv

+incdir+rtl/common
rtl/common/sir_ram_1r1w.v
rtl/carrier/sir_cr_sincos_rom.v
rtl/carrier/sir_cr_sincos.v
rtl/carrier/sir_cr_derotate.v
rtl/carrier/sir_cr_slicer.v
rtl/carrier/sir_cr_rotate.v
-f rtl/equalizer/files.f
dv/sva/sir_equalizer_sva.sv
dv/unit/equalizer/sir_eq_context_sva.sv
dv/unit/equalizer/tb_equalizer.sv

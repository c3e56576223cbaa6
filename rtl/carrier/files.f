+incdir+rtl/carrier
rtl/carrier/sir_cr_sincos_rom.v
rtl/carrier/sir_cr_sincos.v
rtl/carrier/sir_cr_derotate.v
rtl/carrier/sir_cr_slicer.v
rtl/carrier/sir_cr_rotate.v
rtl/carrier/sir_cr_block.v
rtl/carrier/sir_cr_loop.v
rtl/carrier/sir_cr_lock.v
rtl/carrier/sir_cr_corr.v
rtl/carrier/sir_cr_blend.v
rtl/carrier/sir_cr_offload.v
rtl/carrier/sir_cr_mode.v
rtl/carrier/sir_cr_pipeline.v
rtl/carrier/sir_carrier_rec.v

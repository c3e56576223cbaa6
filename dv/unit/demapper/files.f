+incdir+rtl/common
-f rtl/demapper/files.f
dv/sva/sir_demapper_sva.sv
dv/unit/demapper/dm_model.sv
dv/unit/demapper/tb_demapper.sv

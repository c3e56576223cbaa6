+incdir+rtl/common
-f rtl/mixer/files.f
dv/sva/sir_nco_sva.sv
dv/sva/sir_mixer_bank_sva.sv
dv/unit/mixer/spur_fft.cpp
dv/unit/mixer/tb_mixer.sv

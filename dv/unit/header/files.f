+incdir+rtl/common
-f rtl/header/files.f
dv/sva/sir_header_dec_sva.sv
dv/sva/sir_header_dec_formal_sva.sv
dv/unit/header/tb_header.sv

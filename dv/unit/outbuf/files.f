+incdir+rtl/common
rtl/common/sir_ram_1r1w.v
-f rtl/outbuf/files.f
dv/sva/sir_out_buf_sva.sv
dv/sva/sir_out_buf_formal_sva.sv
dv/sva/sir_out_buf_cover.sv
dv/unit/outbuf/tb_outbuf.sv

+incdir+rtl/common
rtl/common/sir_fifo.v
-f rtl/cic/files.f
dv/sva/sir_fifo_sva.sv
dv/sva/sir_cic_sva.sv
dv/sva/sir_cic_bank_sva.sv
dv/sva/sir_fifo_formal_sva.sv
dv/sva/sir_cic_bank_formal_sva.sv
dv/unit/cic/tb_cic.sv

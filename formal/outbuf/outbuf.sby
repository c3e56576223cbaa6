# ============================================================================
# outbuf.sby : output buffer stream rules, order and framing proof
# ============================================================================
# Reduced configuration: 2 carriers and 4 pages of 2 beats (SIR_NCAR = 2,
# SIR_OB_PAGES = 4, SIR_OB_PAGE = 2, SIR_OB_BEATS = 8), with a free beat
# source in place of sir_ob_pack.

[tasks]
stream
pages
frames

[options]
stream: mode prove
pages: mode bmc
pages: depth 10
frames: mode bmc
frames: depth 12

[engines]
stream: abc pdr
pages: abc bmc3
frames: abc bmc3

[script]
stream: read_slang -I . --top sir_out_buf_formal sir_ram_1r1w.v sir_ob_pack_stub.sv sir_ob_desc.v sir_out_buf.v sir_out_buf_formal.sv
pages: read_slang -I . -D FORMAL_PAGES --top sir_out_buf_formal sir_ram_1r1w.v sir_ob_pack_stub.sv sir_ob_desc.v sir_out_buf.v sir_out_buf_formal.sv
frames: read_slang -I . -D FORMAL_FRAMES --top sir_out_buf_formal sir_ram_1r1w.v sir_ob_pack_stub.sv sir_ob_desc.v sir_out_buf.v sir_out_buf_formal.sv
prep -top sir_out_buf_formal
flatten
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
sir_defs.vh $SIR_FORMAL_REDUCED/ob4/sir_defs.vh
rtl/common/sir_ram_1r1w.v
rtl/outbuf/sir_ob_desc.v
rtl/outbuf/sir_out_buf.v
formal/outbuf/sir_ob_pack_stub.sv
formal/outbuf/sir_out_buf_formal.sv

# ============================================================================
# header.sby : header decoder order, tag and latency proof
# ============================================================================

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -I . --top sir_header_dec_formal sir_header_bm.v sir_header_chien.v sir_header_dec.v sir_header_dec_formal.sv
prep -top sir_header_dec_formal

[files]
rtl/common/sir_defs.vh
rtl/common/sir_gf64.vh
rtl/header/sir_header_bm.v
rtl/header/sir_header_chien.v
rtl/header/sir_header_dec.v
formal/header/sir_header_dec_formal.sv

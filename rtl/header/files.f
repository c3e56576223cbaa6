rtl/header/sir_header_bm.v
rtl/header/sir_header_chien.v
rtl/header/sir_header_dec.v

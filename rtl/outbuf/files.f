rtl/outbuf/sir_ob_pack.v
rtl/outbuf/sir_ob_desc.v
rtl/outbuf/sir_out_buf.v

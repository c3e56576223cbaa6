# ============================================================================
# header_dec.mk : header decoder, whole unit
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_header_dec

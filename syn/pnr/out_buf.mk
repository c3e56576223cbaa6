# ============================================================================
# out_buf.mk : output buffer, whole unit
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_out_buf

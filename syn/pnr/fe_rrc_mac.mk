# ============================================================================
# fe_rrc_mac.mk : RRC filter MAC without its parts
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_mac
export SIR_PNR_EVERT = *.u_part

# The parameters of the RRC filter's instance (SIR_FE_RRC_UNIQUE products,
# SIR_FE_RRC_FRAC fraction bits, I and Q lanes).
export VERILOG_TOP_PARAMS = TERMS 64 EXTRA 0 SHIFT 15 LANES 2

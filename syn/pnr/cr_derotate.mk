# ============================================================================
# cr_derotate.mk : carrier-recovery derotator with its sine and cosine tables
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_cr_derotate

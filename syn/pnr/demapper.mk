# ============================================================================
# demapper.mk : SNR estimator and demapper, whole unit
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_demapper

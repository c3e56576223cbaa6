# ============================================================================
# fe_top.mk : filter engine with its schedulers cut out
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_filter_engine
export SIR_PNR_EVERT = u_sched u_comp u_rrc u_halfband u_inbuf u_coef u_ctx_hb u_ctx_comp u_ctx_rrc

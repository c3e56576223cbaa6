# ============================================================================
# fe_ctx_hb.mk : filter engine with its half-band context file
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_filter_engine
export SIR_PNR_EVERT = u_sched u_comp u_rrc u_halfband u_inbuf u_coef u_ctx_comp u_ctx_rrc

# Each data pin of the context macros holds 50 ps past the clock, on top of
# the clock uncertainty, so it needs a chain of hold buffers at BC. Their
# count passes the default limit of 60 % of the instances, and repair
# allows at most 100 %.
export SIR_MAX_BUFFER_PERCENT = 100

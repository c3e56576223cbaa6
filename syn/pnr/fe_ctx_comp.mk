# ============================================================================
# fe_ctx_comp.mk : filter engine with its compensation context file
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_filter_engine
export SIR_PNR_EVERT = u_sched u_comp u_rrc u_halfband u_inbuf u_coef u_ctx_hb u_ctx_rrc

# The engine's own logic is also in fe_ctx_hb. It is kept here so that the
# context file gets the parameters of its instance.

# As in fe_ctx_hb and fe_ctx_rrc, the hold buffers on the data pins of the
# context macros need room after placement.
export CORE_UTILIZATION = 30

# ============================================================================
# fe_ctx_rrc.mk : filter engine with its RRC context file
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_filter_engine
export SIR_PNR_EVERT = u_sched u_comp u_rrc u_halfband u_inbuf u_coef u_ctx_hb u_ctx_comp

# The engine's own logic is also in fe_ctx_hb. It is kept here so that the
# context file gets the parameters of its instance.

# The macros of the context file need a chain of hold buffers on every data
# pin, about 35,000 in all, which nearly doubles the cell count after
# placement. At the shared utilization and density the global route did not
# converge, so the core is sized at 25 % and the cells are placed at a
# density of 0.35 to leave room for the buffers.
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.35

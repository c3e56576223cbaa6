# ============================================================================
# fe_ctx_rrc.mk : RRC context file of the filter engine
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fe_ctx
export SIR_PNR_INSTANCE   = */u_ctx_rrc

# The parameters of the instance. CTX_W is the width of its old_ctx pin,
# which make sta-block compares with the port of this run.
export VERILOG_TOP_PARAMS = CTX_W 4032 WORD_LOG2 2

# The macros of the context file need a chain of hold buffers on every data
# pin, about 35,000 in all, which nearly doubles the cell count after
# placement. At the shared utilization and density the global route did not
# converge, so the core is sized at 25 % and the cells are placed at a
# density of 0.35 to leave room for the buffers.
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.35

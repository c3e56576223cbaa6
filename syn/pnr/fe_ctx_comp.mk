# ============================================================================
# fe_ctx_comp.mk : compensation context file of the filter engine
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fe_ctx
export SIR_PNR_INSTANCE   = */u_ctx_comp

# The parameters of the instance. CTX_W is the width of its old_ctx pin,
# which make sta-block compares with the port of this run.
export VERILOG_TOP_PARAMS = CTX_W 256 WORD_LOG2 0

# As in fe_ctx_hb and fe_ctx_rrc, the hold buffers on the data pins of the
# context macros need room after placement.
export CORE_UTILIZATION = 30

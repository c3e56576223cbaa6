# ============================================================================
# fe_ctx_hb.mk : half-band context file of the filter engine
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fe_ctx
export SIR_PNR_INSTANCE   = */u_ctx_hb

# The parameters of the instance. CTX_W is the width of its old_ctx pin,
# which make sta-block compares with the port of this run.
export VERILOG_TOP_PARAMS = CTX_W 663 WORD_LOG2 0

# Each data pin of the context macros holds 50 ps past the clock, on top of
# the clock uncertainty, so it needs a chain of hold buffers at BC. Their
# count passes the default limit of 60 % of the instances, and repair
# allows at most 100 %.
export SIR_MAX_BUFFER_PERCENT = 100

# About 9,400 hold buffers are inserted in the clock-tree step, and at the
# shared utilization of 40 % the macros with their halos leave too little
# room, so detailed placement failed on the port buffers. The core is sized
# at 30 %.
export CORE_UTILIZATION = 30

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

# About 9,400 hold buffers are inserted in the clock-tree step, and at the
# shared utilization of 40 % the macros with their halos leave too little
# room, so detailed placement failed on the port buffers. The core is sized
# at 30 %.
export CORE_UTILIZATION = 30

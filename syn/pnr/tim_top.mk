# ============================================================================
# tim_top.mk : timing recovery with its context file
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_timing
export SIR_PNR_EVERT = u_farrow_i u_farrow_q u_gain u_loop u_mu

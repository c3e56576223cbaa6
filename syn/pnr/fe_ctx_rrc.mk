# ============================================================================
# fe_ctx_rrc.mk : RRC context file of the filter engine
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fe_ctx
export SIR_PNR_INSTANCE   = */u_ctx_rrc

# The parameters of the instance. CTX_W is the width of its old_ctx pin,
# which make sta-block compares with the port of this run.
export VERILOG_TOP_PARAMS = CTX_W 4032 WORD_LOG2 2

# As in fe_ctx_hb, the data pins of the context macros and the 4,032 old_ctx
# inputs need chains of hold buffers. Built from BUFx2 they were about 35,000
# and nearly doubled the cells after placement, so they are built from
# HB4xp67. The other xp cells stay out of use.
export SIR_MAX_BUFFER_PERCENT = 100
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* \
  HB1xp*_ASAP7* HB2xp*_ASAP7* HB3xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# At the shared utilization and density the global route did not converge, so
# the core is sized at 25 % and the cells are placed at a density of 0.35.
# The 8,238 port bits are placed two tracks apart, which spreads them over
# most of the edge.
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.35
export PLACE_PINS_ARGS  = -min_distance 2 -min_distance_in_tracks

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
# the clock uncertainty, and every old_ctx input reaches its shadow register
# 50 ps after the clock. Both need a chain of hold buffers at BC, and their
# count passes the default limit of 60 % of the instances, so repair allows
# at most 100 %.
export SIR_MAX_BUFFER_PERCENT = 100

# The platform keeps every xp67 cell out of use, the hold buffers HB1xp67 to
# HB4xp67 among them, and repair then builds the hold chains from BUFx2.
# HB4xp67 gives about three times the delay of BUFx2 at BC in 1.4 times the
# area, so it is let back in for hold repair, which picks the buffer with the
# most delay per area. The other xp cells stay out of use.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* \
  HB1xp*_ASAP7* HB2xp*_ASAP7* HB3xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# The macros with their halos take 3,145 um^2, and the core is sized at 30 %
# to leave room for the hold buffers. The cells are placed at a density of
# 0.40 and the pins six tracks apart, so that the buffers of the input chains
# do not pile up at a stretch of the edge.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.40
export PLACE_PINS_ARGS  = -min_distance 6 -min_distance_in_tracks

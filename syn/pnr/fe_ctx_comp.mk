# ============================================================================
# fe_ctx_comp.mk : compensation context file of the filter engine
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME        = sir_fe_ctx
export SIR_PNR_INSTANCE   = */u_ctx_comp

# The parameters of the instance. CTX_W is the width of its old_ctx pin,
# which make sta-block compares with the port of this run.
export VERILOG_TOP_PARAMS = CTX_W 256 WORD_LOG2 0

# The 4,096-bit context file stays in flops (the RAM wrapper maps only larger
# arrays to macros), and its register-to-register paths and the old_ctx
# inputs need hold buffers. As in fe_ctx_hb they are built from HB4xp67, and
# the other xp cells stay out of use.
export SIR_MAX_BUFFER_PERCENT = 100
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HAxp*_ASAP7* \
  HB1xp*_ASAP7* HB2xp*_ASAP7* HB3xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# Room for the hold buffers, as in fe_ctx_hb
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.40
export PLACE_PINS_ARGS  = -min_distance 6 -min_distance_in_tracks

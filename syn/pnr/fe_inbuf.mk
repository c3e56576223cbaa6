# ============================================================================
# fe_inbuf.mk : filter-engine input buffer
# ============================================================================
include $(SIR_ROOT)/syn/config.mk

export DESIGN_NAME   = sir_fe_inbuf

# The 32 sample macros with their halos leave too little room at the shared
# utilization of 40 %, and detailed placement in the clock-tree step failed
# on two leaf clock buffers between them. The core is sized at 30 % and the
# cells placed at a density of 0.40.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.40

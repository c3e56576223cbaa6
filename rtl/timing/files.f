rtl/timing/sir_timing_recip.v
rtl/timing/sir_timing_mu.v
rtl/timing/sir_timing_farrow.v
rtl/timing/sir_timing_pi.v
rtl/timing/sir_timing_loop.v
rtl/timing/sir_timing_mode.v
rtl/timing/sir_timing_gain.v
rtl/timing/sir_timing.v

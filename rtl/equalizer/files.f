rtl/equalizer/sir_eq_fir_tap.v
rtl/equalizer/sir_eq_fir.v
rtl/equalizer/sir_eq_tapupd_slot.v
rtl/equalizer/sir_eq_tapupd.v
rtl/equalizer/sir_eq_error.v
rtl/equalizer/sir_eq_centre.v
rtl/equalizer/sir_eq_level.v
rtl/equalizer/sir_eq_read.v
rtl/equalizer/sir_equalizer.v

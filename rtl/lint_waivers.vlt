`verilator_config
// ============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// ============================================================================
// the synchronizer's last stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sir_reset_sync.v"
// the shared localparam files are included whole, and every module uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/common/sir_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/sir_gf64.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/regfile/sir_regmap.vh" -match "*"
// FIFO levels and the full flag of the CIC pair FIFOs are read only by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/cic/sir_cic_bank.v" -match "*'pair_empty'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cic/sir_cic_bank.v" -match "*'pair_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cic/sir_cic.v" -match "*'pair_full'*"
// localparam include files of the filter engine, each module uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/filter/sir_fe_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/filter/sir_fe_tables.vh" -match "*"
// state encodings of the frame synchronizer, each module uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/frame_sync/sir_fs_defs.vh" -match "*"
// the coefficient store tests restarts only, the generation bus serves its checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/filter/sir_fe_coef.v" -match "*'rf_gen'*"
// rounding and flooring drop the fraction bits below the kept result
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_nco.v" -match "*'resid_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_nco.v" -match "*_prod_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_cmul.v" -match "*'sum_?_s4'*"
// the bank takes the whole settings bus and reads only the frequency words
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_mixer_bank.v" -match "*'rf_cfg'*"

// ----------------------------------------------------------------------------
// Carrier recovery
// ----------------------------------------------------------------------------
// the derotator's table outputs serve the equalizer, carrier recovery leaves them open
lint_off -rule PINCONNECTEMPTY -file "*rtl/carrier/sir_carrier_rec.v" -match "*'cos_q'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/carrier/sir_carrier_rec.v" -match "*'sin_q'*"
// the layout include serves the top module and its pipeline, each uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/carrier/sir_cr_defs.vh" -match "*"
// sat16 of the shared functions takes its widest argument and sign-extends the others
lint_off -rule WIDTHEXPAND -file "*rtl/carrier/sir_cr_*.v" -match "*FUNCREF 'sat16'*"
lint_off -rule WIDTHEXPAND -file "*rtl/equalizer/sir_eq_error.v" -match "*FUNCREF 'sat16'*"
// fraction bits dropped by the lock detector's normalization and smoothing shifts
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_lock.v" -match "*'metric_in_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_lock.v" -match "*'metric_diff'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_lock.v" -match "*'amp_diff'*"
// fraction bits dropped by the 181/256 scaling of odd rotations
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_rotate.v" -match "*'sum_prod'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_rotate.v" -match "*'diff_prod'*"

// ----------------------------------------------------------------------------
// Equalizer and demapper
// ----------------------------------------------------------------------------
// the acquisition state reaches every back-end unit, the equalizer does not use it
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/sir_equalizer.v" -match "*'acq_state'*"
// the record store needs the carrier, generation and sequence of the tag, not its flags
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/sir_equalizer.v" -match "*'cr_fb_tag'*"
// the equalizer writes its own latency and range bits over those of the issued tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/sir_equalizer.v" -match "*'hist_s1'*"
// fraction bits dropped by rounding the filter sum and the record phase
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/sir_eq_fir.v" -match "*'re_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/sir_eq_fir.v" -match "*'im_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/sir_eq_error.v" -match "*'phase'*"
// the shifted noise-variance step repeats its sign in the top bit
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/sir_demapper.v" -match "*'nv_step'*"
// fraction bits dropped by the LLR scale product and the Newton step
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/sir_demapper.v" -match "*'scale_s17'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/sir_demapper_recip.v" -match "*'twice_c'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/sir_demapper_recip.v" -match "*'newton_s5'*"
// the metric magnitude is below 2^25 and loses its nine fraction bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/demapper/sir_demapper_metric.v" -match "*'a'*"

`verilator_config
// the synchronizer's last stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sir_reset_sync.v"

// ----------------------------------------------------------------------------
// Carrier recovery
// ----------------------------------------------------------------------------
// the derotator's table outputs serve the equalizer, carrier recovery leaves them open
lint_off -rule PINCONNECTEMPTY -file "*rtl/carrier/sir_carrier_rec.v" -match "*'cos_q'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/carrier/sir_carrier_rec.v" -match "*'sin_q'*"
// the phase detector takes only the imaginary part of the shared rotator
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_loop.v" -match "*'rot_i_s6'*"
// fraction bits dropped by the lock detector's normalization and smoothing shifts
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_lock.v" -match "*'metric_in_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_lock.v" -match "*'metric_diff'*"
// fraction bits dropped by the 181/256 scaling of odd rotations
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_rotate.v" -match "*'sum_prod'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/carrier/sir_cr_rotate.v" -match "*'diff_prod'*"

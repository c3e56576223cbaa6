`verilator_config
// the synchronizer's last stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sir_reset_sync.v"

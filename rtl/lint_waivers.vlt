`verilator_config
// the synchronizer's last stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sir_reset_sync.v"
// the shared localparam include is read whole by every module, which uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/common/sir_defs.vh"

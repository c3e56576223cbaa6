`verilator_config
// the synchronizer's last stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sir_reset_sync.v"
// localparam include files of the filter engine, each module uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/filter/sir_fe_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/filter/sir_fe_tables.vh" -match "*"

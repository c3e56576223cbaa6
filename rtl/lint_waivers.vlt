`verilator_config
// the synchronizer's last stage is the asynchronous reset of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/sir_reset_sync.v"
// localparam include files of the filter engine, each module uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/filter/sir_fe_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*rtl/filter/sir_fe_tables.vh" -match "*"
// rounding and flooring drop the fraction bits below the kept result
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_nco.v" -match "*'resid_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_nco.v" -match "*_prod_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_cmul.v" -match "*'sum_?_s4'*"
// the bank takes the whole settings bus and reads only the frequency words
lint_off -rule UNUSEDSIGNAL -file "*rtl/mixer/sir_mixer_bank.v" -match "*'rf_cfg'*"

# ============================================================================
# acq.sby : symbol issue spacing, order and barrier proof
# ============================================================================
# Reduced configuration: 4 carriers (SIR_NCAR = 4, SIR_CAR_W = 2, tag fields
# moved down by the two carrier bits that are dropped).

[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -I . --top sir_acq_issue_formal sir_rf_rate_rom.v sir_rf_sps_rom.v sir_acq_issue.v sir_acq_issue_formal.sv
prep -top sir_acq_issue_formal
flatten
techmap
setundef -anyseq
opt -fast

[files]
sir_defs.vh $SIR_FORMAL_REDUCED/nc4/sir_defs.vh
rtl/regfile/sir_rf_rate_rom.v
rtl/regfile/sir_rf_sps_rom.v
rtl/acq/sir_acq_issue.v
formal/acq/sir_acq_issue_formal.sv

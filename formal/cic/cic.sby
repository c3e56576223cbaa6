# ============================================================================
# cic.sby : CIC bank pair arbitration proof
# ============================================================================
# Reduced configuration: 4 carriers (SIR_NCAR = 4, SIR_CAR_W = 2, tag fields
# moved down by the two carrier bits that are dropped). Each decimator is
# replaced by a free pair source that pushes at most one pair every four
# clocks (R = 2) into the unit's own sir_fifo.

[tasks]
order
bounds

[options]
order: mode bmc
order: depth 15
bounds: mode bmc
bounds: depth 18

[engines]
order: abc bmc3
bounds: abc bmc3

[script]
order: read_slang -I . --top sir_cic_bank_formal sir_fifo.v sir_cic_stub.sv sir_cic_bank.v sir_cic_bank_formal.sv
bounds: read_slang -I . -D FORMAL_BOUNDS --top sir_cic_bank_formal sir_fifo.v sir_cic_stub.sv sir_cic_bank.v sir_cic_bank_formal.sv
prep -top sir_cic_bank_formal
flatten
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
sir_defs.vh $SIR_FORMAL_REDUCED/nc4/sir_defs.vh
rtl/common/sir_fifo.v
rtl/cic/sir_cic_bank.v
formal/cic/sir_cic_stub.sv
formal/cic/sir_cic_bank_formal.sv

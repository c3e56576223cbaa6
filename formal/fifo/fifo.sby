# ============================================================================
# fifo.sby : sir_fifo order, loss, duplication and count proof
# ============================================================================

[tasks]
prove_d2 depth2
prove_d3 depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang -G DEPTH_LOG2=2 --top sir_fifo_formal sir_fifo.v sir_fifo_formal.sv
depth3: read_slang -G DEPTH_LOG2=3 --top sir_fifo_formal sir_fifo.v sir_fifo_formal.sv
prep -top sir_fifo_formal

[files]
rtl/common/sir_fifo.v
formal/fifo/sir_fifo_formal.sv

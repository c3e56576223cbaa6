rtl/common/sir_reset_sync.v
rtl/common/sir_ram_sp.v
rtl/common/sir_ram_1r1w.v
rtl/common/sir_fifo.v
rtl/common/sir_mode_pending.v

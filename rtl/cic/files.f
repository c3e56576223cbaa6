rtl/cic/sir_cic_integ.v
rtl/cic/sir_cic.v
rtl/cic/sir_cic_bank.v

rtl/mixer/sir_nco_table.v
rtl/mixer/sir_nco.v
rtl/mixer/sir_cmul.v
rtl/mixer/sir_mixer_bank.v

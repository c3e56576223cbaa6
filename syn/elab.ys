# ============================================================================
# elab.ys : read the whole design, look for latches, loops and bad nets
# ============================================================================
read_slang -f rtl/sir_demod.f --top sir_demod
hierarchy -check -top sir_demod
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr

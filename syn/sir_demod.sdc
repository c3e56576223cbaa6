# ============================================================================
# sir_demod.sdc : 425 MHz clock and port delays
# ============================================================================
# Time is in picoseconds.

set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every port but the clock gets a minimum and a maximum delay. The reset is
# included, because in a unit or submodule run it is the synchronized reset
# released by a flop of the top level, so recovery and removal are timed.
# The minimum input delay stands for the clock latency and clock-to-output
# delay of the sending register. That register sits on the same clock tree
# as the registers of the run, so a port is not held to an ideal clock edge.
set inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk"} {
    lappend inputs $port
  }
}
set_input_delay  -max 900 -clock clk $inputs
set_input_delay  -min 250 -clock clk $inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min 60  -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# At the top level and in the reset synchronizer the reset pin is asserted
# asynchronously and released through the synchronizer, so no timing path
# starts at it.
if {[current_design] in {sir_demod sir_reset_sync}} {
  set_false_path -from [get_ports rst_n]
}

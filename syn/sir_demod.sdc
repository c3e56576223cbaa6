# ============================================================================
# sir_demod.sdc : 425 MHz clock and port delays
# ============================================================================
# Time is in picoseconds.

set clk_period      2353
set clk_uncertainty 50
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The block is laid out run by run, and a path cut between two runs is timed
# in part by each, so the budgets of its two ends must sum to the cycle. The
# sending run has its own register-to-port time, and its check holds the port
# to that time after the edge. The receiving run assumes the same time plus
# an allowance for the net between the runs, which no run contains, so for
# every cut the maximum output and input delays sum to at least the period
# less the uncertainty. A path from an input to an output of one run is
# given no time at all, because it could be the middle of such a chain.
#
# For hold the sending run's check keeps its port from changing before the
# uncertainty less its minimum output delay, and the receiving run assumes
# no later change than that. Every port but the clock gets all four delays.
# The reset is included, because in a unit or submodule run it is the
# synchronized reset released by a flop of the top level, so recovery and
# removal are timed against the same budgets.
set port_send_max    600
set port_net_max     50
set port_out_min     0

set port_in_max      [expr {$port_send_max + $port_net_max}]
set port_out_max     [expr {$clk_period - $clk_uncertainty - $port_send_max}]
set port_in_min      [expr {$clk_uncertainty - $port_out_min}]

set inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ne "clk"} {
    lappend inputs $port
  }
}
set_input_delay  -max $port_in_max  -clock clk $inputs
set_input_delay  -min $port_in_min  -clock clk $inputs
set_output_delay -max $port_out_max -clock clk [all_outputs]
set_output_delay -min $port_out_min -clock clk [all_outputs]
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

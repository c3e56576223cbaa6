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
set data_inputs [list]
foreach port [get_ports *] {
  set name [get_name $port]
  if {$name ne "clk" && $name ne "rst_n" && [get_property $port direction] eq "input"} {
    lappend data_inputs $port
  }
}
set_input_delay  -max 900 -clock clk $data_inputs
set_input_delay  -min 60  -clock clk $data_inputs
set_output_delay -max 900 -clock clk [all_outputs]
set_output_delay -min 60  -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset is asserted asynchronously and released through the synchronizer.
set_false_path -from [get_ports rst_n]

# ============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
foreach lib $::env(SIR_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SIR_NETLIST)
link_design $::env(SIR_TOP)
read_sdc $::env(SIR_ROOT)/syn/sir_demod.sdc

# ----------------------------------------------------------------------------
# Reset recovery
# ----------------------------------------------------------------------------
# Recovery and removal checks end on the asynchronous set and reset pins of
# the flops. Before placement the synchronized reset is one unbuffered net
# with the fanout of the whole block, so these checks are left to the layout
# flow and only data pins are timed here.
set all_ends [sta::endpoints]
set async_ends {}
set data_ends {}
foreach pin $all_ends {
  if {[regexp {/(RESETN|SETN)$} [get_full_name $pin]]} {
    lappend async_ends $pin
  } else {
    lappend data_ends $pin
  }
}
if {[llength $async_ends] == 0 || [llength $data_ends] == 0} {
  puts "sta: [llength $async_ends] reset and [llength $data_ends] data endpoints, netlist not as expected"
  exit 1
}
set_false_path -to $async_ends
puts "sta: [llength $data_ends] data endpoints timed, [llength $async_ends] reset endpoints left to layout"

# ----------------------------------------------------------------------------
# Whole design
# ----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format full_clock_expanded \
  -fields {fanout cap slew}
report_wns
report_tns

# ----------------------------------------------------------------------------
# Per unit
# ----------------------------------------------------------------------------
# A unit synthesized as the top has no units below it.
foreach unit $::env(SIR_UNITS) {
  set ends {}
  foreach pin $data_ends {
    if {[string match "u_$unit/*" [get_full_name $pin]]} {
      lappend ends $pin
    }
  }
  if {[llength $ends] == 0} {
    puts "sta: unit $unit has no endpoint in the netlist"
    exit 1
  }
  puts "sta: unit $unit, [llength $ends] endpoints"
  report_checks -path_delay max -to $ends -group_path_count 10 -endpoint_path_count 1 -format summary
}

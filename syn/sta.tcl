# ============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# ============================================================================
foreach lib $::env(SIR_STA_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SIR_NETLIST) {
  read_verilog $netlist
}
link_design $::env(SIR_TOP)
read_sdc $::env(SIR_ROOT)/syn/sir_demod.sdc

# ----------------------------------------------------------------------------
# Reset recovery
# ----------------------------------------------------------------------------
# Before placement the synchronized reset is one unbuffered net with the
# fanout of the whole block, so recovery and removal are left out here and
# only data pins are timed. They are timed where the reset tree exists, in
# each layout run and in make sta-block.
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
puts "sta: [llength $data_ends] data endpoints timed, [llength $async_ends] reset endpoints not timed before placement"

# ----------------------------------------------------------------------------
# Path groups
# ----------------------------------------------------------------------------
# Paths from and to ports are reported apart from register paths, because at
# a unit's boundary they rest on the port delays of the SDC.
group_path -name in_to_reg -from [all_inputs] -to [all_registers -data_pins]
group_path -name reg_to_out -from [all_registers -clock_pins] -to [all_outputs]
group_path -name in_to_out -from [all_inputs] -to [all_outputs]

# ----------------------------------------------------------------------------
# Whole design
# ----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format summary
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format full_clock_expanded \
  -fields {fanout cap slew}
report_wns
report_tns
# worst path of each group, named by where it starts and ends
set worst ""
foreach path [find_timing_paths -path_delay max -group_path_count 1] {
  set from_port [expr {[string first / [get_full_name [get_property $path startpoint]]] < 0}]
  set to_port [expr {[string first / [get_full_name [get_property $path endpoint]]] < 0}]
  set group [lindex {reg_to_reg reg_to_out in_to_reg in_to_out} [expr {2 * $from_port + $to_port}]]
  set slack [get_property $path slack]
  puts [format "sta: group %-10s worst slack %8.1f ps" $group $slack]
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
}
if {$worst eq ""} {
  puts "sta: no constrained path"
  exit 1
}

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

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------
# The make targets read this line and fail without it.
puts [format "sta: worst slack %.1f ps, %s" $worst [expr {$worst < 0 ? "missed" : "met"}]]

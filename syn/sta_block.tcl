# ============================================================================
# sta_block.tcl : block timing from the routed layout runs
# ============================================================================
# The netlist and its list of parasitics come from syn/block.py.
source $::env(SIR_BLOCK_DIR)/block.tcl

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(SIR_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
foreach netlist $block_netlists {
  read_verilog $netlist
}
link_design $block_top
read_sdc $::env(SIR_ROOT)/syn/sir_demod.sdc
set_propagated_clock [all_clocks]

# ----------------------------------------------------------------------------
# Parasitics
# ----------------------------------------------------------------------------
# Each run's extraction is read under every instance that the run stands
# for. The nets between runs are not laid out, so they have pin loads only.
foreach item $block_parasitics {
  lassign $item path spef
  if {$path eq ""} {
    read_spef $spef
  } else {
    read_spef -path $path $spef
  }
}
report_parasitic_annotation

# ----------------------------------------------------------------------------
# Checks per corner
# ----------------------------------------------------------------------------
# Recovery and removal are timed on the reset tree inside each run and on
# the net from the reset synchronizer to the runs, which has no buffers.
set async_pins {}
foreach pin [sta::endpoints] {
  if {[regexp {/(RESETN|SETN)$} [get_full_name $pin]]} {
    lappend async_pins $pin
  }
}
puts "sta-block: [llength [sta::endpoints]] endpoints, [llength $async_pins] reset pins"

# A run may hold no flip-flop with a reset, but the block must.
set reset_checks [expr {[llength $async_pins] > 0}]
if {!$reset_checks} {
  if {$block_top eq "sir_demod"} {
    puts "sta-block: no reset pins in the block"
    exit 1
  }
  puts "sta-block: no reset pins, so no recovery or removal check"
}

proc worst {delay corner args} {
  set slack ""
  foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 {*}$args] {
    set value [get_property $path slack]
    if {$slack eq "" || $value < $slack} {
      set slack $value
    }
  }
  return $slack
}

set worst_all ""
foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 5 -endpoint_path_count 1 -format summary
  report_checks -path_delay min -corner $corner -group_path_count 5 -endpoint_path_count 1 -format summary
  report_checks -path_delay max -corner $corner -format full_clock_expanded -fields {fanout cap slew}
  report_checks -path_delay min -corner $corner -format full_clock_expanded -fields {fanout cap slew}
  set line "sta-block: $corner"
  set checks [list setup max {} hold min {}]
  if {$reset_checks} {
    lappend checks recovery max [list -to $async_pins] removal min [list -to $async_pins]
  }
  foreach {check delay filter} $checks {
    set slack [worst $delay $corner {*}$filter]
    if {$slack eq ""} {
      puts "sta-block: $corner $check has no constrained path"
      exit 1
    }
    append line [format " %s %.1f" $check $slack]
    if {$worst_all eq "" || $slack < $worst_all} {
      set worst_all $slack
    }
  }
  puts $line
}

# ----------------------------------------------------------------------------
# Result
# ----------------------------------------------------------------------------
# The make target reads this line and fails without it.
puts [format "sta: worst slack %.1f ps, %s" $worst_all [expr {$worst_all < 0 ? "missed" : "met"}]]

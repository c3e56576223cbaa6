# ============================================================================
# screen.tcl : port paths of a layout run before layout
# ============================================================================
foreach lib $::env(SIR_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SIR_NETLIST)
link_design $::env(SIR_TOP)
read_sdc $::env(SIR_ROOT)/syn/sir_demod.sdc

# ----------------------------------------------------------------------------
# Start and end sets
# ----------------------------------------------------------------------------
# Reset pins are left out as in syn/sta.tcl, because the reset tree is built
# only in layout. The RAM macros are no registers to all_registers, so their
# clock pins are added to the register starts by hand.
set async_ends {}
foreach pin [sta::endpoints] {
  if {[regexp {/(RESETN|SETN)$} [get_full_name $pin]]} {
    lappend async_ends $pin
  }
}
if {[llength $async_ends] > 0} {
  set_false_path -to $async_ends
}

set in_ports {}
foreach port [all_inputs] {
  if {[get_name $port] ne "clk"} {
    lappend in_ports $port
  }
}
set out_ports [all_outputs]
set reg_starts [all_registers -clock_pins]
foreach cell [get_cells *] {
  if {[string match fakeregfile* [get_property $cell ref_name]]} {
    foreach pin [get_pins -of_objects $cell] {
      if {[get_name $pin] in {rclk wclk}} {
        lappend reg_starts $pin
      }
    }
  }
}
puts "screen: ports [llength $in_ports] in [llength $out_ports] out, starts [llength $reg_starts], reset ends [llength $async_ends]"

# ----------------------------------------------------------------------------
# Path listing
# ----------------------------------------------------------------------------
# One line per endpoint, with the named nets the path passes, so that a path
# through ABC cells can still be placed in the RTL.
proc screen_paths {group paths} {
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set nets {}
    foreach point [get_property $path points] {
      set pin [get_property $point pin]
      if {[get_property $pin direction] ne "output"} {
        continue
      }
      foreach net [get_nets -quiet -of_objects $pin] {
        if {$net eq "NULL"} {
          continue
        }
        set name [get_full_name $net]
        if {![regexp {^_[0-9]+_$} $name] && [lsearch -exact $nets $name] < 0} {
          lappend nets $name
        }
      }
    }
    puts [format "screen: path %s %.1f %s %s %s" $group [get_property $path slack] \
      $start $end [join $nets " "]]
  }
}

proc screen_group {group from to listed_below} {
  set args [list -path_delay max -group_path_count 1 -endpoint_path_count 1]
  if {$from ne ""} {
    lappend args -from $from
  }
  if {$to ne ""} {
    lappend args -to $to
  }
  set worst [find_timing_paths {*}$args]
  if {[llength $worst] == 0} {
    puts "screen: worst $group none"
    return
  }
  puts [format "screen: worst %s %.1f" $group [get_property [lindex $worst 0] slack]]
  screen_paths worst_$group $worst
  set args [lreplace $args 2 3 -group_path_count 100000]
  screen_paths $group [find_timing_paths {*}$args -slack_max $listed_below]
}

set ends {}
foreach pin [sta::endpoints] {
  if {[get_property $pin direction] ne "output"} {
    lappend ends $pin
  }
}

screen_group in_to_out $in_ports $out_ports 1e9
screen_group reg_to_out $reg_starts $out_ports 150
if {[llength $ends] > 0} {
  screen_group in_to_reg $in_ports $ends 0
  screen_group reg_to_reg $reg_starts $ends 0
} else {
  puts "screen: worst in_to_reg none"
  puts "screen: worst reg_to_reg none"
}

# ----------------------------------------------------------------------------
# Input to output pairs
# ----------------------------------------------------------------------------
set pairs 0
set fed 0
foreach port $out_ports {
  set inputs 0
  foreach start [get_fanin -to $port -startpoints_only -flat] {
    if {[get_property $start direction] eq "input" && [string first / [get_full_name $start]] < 0 \
      && [get_full_name $start] ne "clk"} {
      incr inputs
    }
  }
  if {$inputs > 0} {
    incr fed
    incr pairs $inputs
  }
}
puts "screen: in_to_out outputs $fed pairs $pairs"
puts "screen: done"

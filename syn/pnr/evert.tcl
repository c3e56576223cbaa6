# ============================================================================
# evert.tcl : cut child instances out of a layout run
# ============================================================================
# Sourced by the flow after the top is elaborated. Each instance pattern in
# SIR_PNR_EVERT is laid out in a run of its own, so it is removed here and
# its pins become ports of this run.

set top $::env(DESIGN_NAME)

foreach pattern [env_var_or_empty SIR_PNR_EVERT] {
  if {[llength [tee -q -s result.string select -list $top/c:$pattern]] == 0} {
    error "evert: no instance of $top matches $pattern"
  }
  expose -evert -sep __ $top/c:$pattern
}

# ----------------------------------------------------------------------------
# Port names
# ----------------------------------------------------------------------------
# The clock and reset of a cut instance come from the run's own ports.
delete -port $top/w:*__clk $top/w:*__rst_n

# Instances in generate blocks give names with brackets and dots, which the
# layout tools would read as bus bits and hierarchy.
yosys cd $top
foreach wire [tee -q -s result.string select -list w:*__*] {
  set name [lindex [split $wire /] end]
  set clean [regsub -all {[\[\].]} $name _]
  if {$clean ne $name} {
    yosys rename $name $clean
  }
}
yosys cd ..

# ----------------------------------------------------------------------------
# Feedthroughs
# ----------------------------------------------------------------------------
# An output that is wired straight to inputs or constants (ports of the run or
# pins of another cut instance) holds no logic of this run. It is connected at the
# level above, so both ports are removed here. Kept, they make most of the
# pins of a cut-out run and fill its die with port buffers.
proc sir_top_rtlil {top} {
  set path [file join $::env(OBJECTS_DIR) sir_evert_top.rtlil]
  yosys select -none
  yosys select $top
  yosys write_rtlil -selected $path
  yosys select -clear
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

if {[llength [env_var_or_empty SIR_PNR_EVERT]] > 0} {
  yosys opt_clean -purge $top
  set text [sir_top_rtlil $top]
  set inputs [dict create]
  set outputs [dict create]
  set ports [regexp -all -inline -line {^\s*wire .*\m(input|output) \d+ \\(\S+)$} $text]
  foreach {-> direction name} $ports {
    dict set ${direction}s $name 1
  }
  set sources [dict create]
  foreach {-> sink driver} [regexp -all -inline -line {^\s*connect \\(\S+) (.+)$} $text] {
    if {![dict exists $outputs $sink]} {
      continue
    }
    # every chunk of the driver an input, a slice of one or a constant
    set chunks [regexp -all -inline {\\\S+(?: \[[0-9:]+\])?|[0-9]+'[01xz]+} $driver]
    set rest [string trim [regsub -all {\\\S+(?: \[[0-9:]+\])?|[0-9]+'[01xz]+|[{}]} $driver ""]]
    set names [list]
    foreach chunk $chunks {
      if {[regexp {^\\(\S+)} $chunk -> name]} {
        lappend names $name
      }
    }
    set straight [expr {$rest eq "" && [llength $chunks] > 0}]
    foreach name $names {
      if {![dict exists $inputs $name]} {
        set straight 0
      }
    }
    if {$straight} {
      yosys delete -port $top/w:$sink
      foreach name $names {
        dict set sources $name 1
      }
    }
  }
  yosys opt_clean -purge $top

  # inputs left without a load
  set text [sir_top_rtlil $top]
  foreach source [dict keys $sources] {
    if {[regexp -all -line -- "\\\\${source}(\\s|\$)" $text] <= 1} {
      yosys delete -port $top/w:$source
    }
  }
  yosys opt_clean -purge $top
  puts "evert: [dict size $sources] inputs fed outputs straight through"
}

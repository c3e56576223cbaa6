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

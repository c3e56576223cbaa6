# ============================================================================
# report.tcl : layout summary of one run for pnr_report.py
# ============================================================================
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set summary [open $::env(REPORTS_DIR)/sir_pnr.rpt w]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fill, tap and decap cells are left out of the count and the area.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || [string match "ENDCAP*" $type] || $type eq "CORE_WELLTAP"
      || [string match "DECAP*" [$master getName]] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary "== design"
puts $summary "top [current_design]"
puts $summary "cells $cells"
puts $summary "macros $macros"
puts $summary [format "area %.1f" $area]
puts $summary [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]
puts $summary [format "period %.1f" [get_property [get_clocks clk] period]]

# ----------------------------------------------------------------------------
# Worst slack per corner
# ----------------------------------------------------------------------------
# Recovery and removal checks count as setup and hold.
foreach corner $::env(CORNERS) {
  puts $summary "== timing $corner"
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts $summary "$check none"
    } else {
      puts $summary [format "%s %.1f" $check $worst]
    }
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "== route"
puts $summary "nets [llength [$block getNets]]"
puts $summary "unrouted $unrouted"
close $summary

# ============================================================================
# clock_pin.tcl : clock pin alone at the middle of the bottom edge
# ============================================================================
# With the pins one track apart, the router left the clock pin of fe_sched
# closer than the M4 spacing to its neighbours of the settings bus. The clock
# pin is therefore placed before the other pins, and a stretch of the edge
# around it is kept free of them.
set clock_port [[ord::get_db_block] findBTerm clk]
if {$clock_port ne "NULL"} {
  lassign [ord::get_die_area] die_x0 die_y0 die_x1 die_y1
  set half_gap  [expr {min(1.5, ($die_x1 - $die_x0) / 8.0)}]
  set pitch     0.144
  set clock_x   [expr {$pitch * round(($die_x0 + $die_x1) / (2.0 * $pitch))}]

  place_pin -pin_name clk -layer M5 -location [list $clock_x $die_y0] -force_to_die_boundary

  set gap [format "bottom:%.3f-%.3f" [expr {$clock_x - $half_gap}] [expr {$clock_x + $half_gap}]]
  set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] -exclude $gap]
  puts "clock_pin: clk on M5 at x $clock_x, $gap kept free"
}

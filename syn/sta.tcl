# ============================================================================
# sta.tcl : time the synthesized netlist at the slow corner
# ============================================================================
foreach lib $::env(SIR_STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SIR_NETLIST)
link_design sir_demod
read_sdc $::env(SIR_ROOT)/syn/sir_demod.sdc

# The synchronized reset net is unbuffered before placement, so its recovery
# paths are left to the layout flow.
set_false_path -from [get_cells -hierarchical *u_reset_sync*]

report_checks -path_delay max -group_path_count 5 -format end
report_wns
report_tns

# ============================================================================
# top.tcl : gate netlist of the top level around unit netlists
# ============================================================================
# The units stay black boxes under their own names, so the netlist links to
# the netlists of the per-unit runs. Only the reset synchronizer is mapped.
yosys -import

set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions \
  --top sir_demod -I $::env(SIR_ROOT)/rtl/common]
foreach unit $::env(SIR_UNITS) {
  lappend slang_args --blackboxed-module sir_$unit
}
read_slang {*}$slang_args {*}$::env(SIR_RTL_FILES)
hierarchy -check -top sir_demod
synth -top sir_demod -flatten

set lib_args {}
foreach lib $::env(SIR_CELL_LIBS) {
  lappend lib_args -liberty $lib
  read_liberty -lib $lib
}
dfflibmap -liberty $::env(SIR_SEQ_LIB)
abc {*}$lib_args
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets
opt_clean -purge
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $::env(SIR_TOP_NETLIST)

# The unit instances carry the units' localparams, which the unit netlists do
# not declare, so they are dropped.
set handle [open $::env(SIR_TOP_NETLIST)]
set lines [split [read $handle] "\n"]
close $handle
set kept {}
set module ""
foreach line $lines {
  if {[regexp {^  (sir_\w+) #\($} $line -> name]} {
    set module $name
  } elseif {$module ne "" && [regexp {^  \) (\S+) \($} $line -> instance]} {
    lappend kept "  $module $instance ("
    set module ""
  } elseif {$module eq ""} {
    lappend kept $line
  }
}
set handle [open $::env(SIR_TOP_NETLIST) w]
puts -nonewline $handle [join $kept "\n"]
close $handle

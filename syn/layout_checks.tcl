# Corner timing and routing of a finished layout, read by syn/layout_report.py

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Parasitics and clocks as in the flow's final report
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set out [open $::env(REPORTS_DIR)/hk_layout_checks.txt w]

source $::env(HK_ROOT)/syn/slack.tcl

# Setup and hold of every path at both corners
foreach corner {WC BC} {
  puts $out "setup $corner [corner_slack $corner max {}]"
  puts $out "hold $corner [corner_slack $corner min {}]"
}

# Reset recovery and removal
set async_pins [all_registers -async_pins]
puts $out "async_pins [llength $async_pins]"
if {[llength $async_pins] > 0} {
  puts $out "recovery WC [corner_slack WC max $async_pins]"
  puts $out "removal BC [corner_slack BC min $async_pins]"
}

# Clock state and ports, for the constraint check
foreach clock [all_clocks] {
  set propagated [get_property $clock is_propagated]
  puts $out "clock [get_name $clock] [get_property $clock period] propagated $propagated"
}
foreach port [all_inputs] {
  puts $out "input [get_full_name $port]"
}
foreach port [all_outputs] {
  puts $out "output [get_full_name $port]"
}
# Signal nets with two or more pins and no wire
set unrouted 0
set routable 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr routable
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted of $routable"
puts $out end
close $out

# Worst paths for the reader
foreach corner {WC BC} {
  foreach delay {max min} {
    puts "\n==== $delay at $corner"
    report_checks -path_delay $delay -scenes [get_scenes $corner] \
      -fields {slew cap fanout} -digits 1
  }
}

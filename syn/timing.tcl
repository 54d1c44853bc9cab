# Slow-corner timing of a synthesized netlist, worst path per group
foreach lib $::env(HK_LIBS) { read_liberty $lib }
read_verilog $::env(HK_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(HK_ROOT)/syn/constraint.sdc
set_wire_load_mode top
report_checks -path_delay max -group_path_count 1 -digits 1 -format full_clock_expanded
report_checks -path_delay min -group_path_count 1 -digits 1
set worst [sta::worst_slack -max]
puts "worst setup slack: [format %.1f $worst] ps"
puts "worst hold slack: [format %.1f [sta::worst_slack -min]] ps"
report_tns
puts "cells: [llength [get_cells -hierarchical *]]"

# Band sum of hk_tx4d, sourced by timing.tcl: from the NCO output registers of
# both bands through the add and clamp into the first register of the x-term
# section. Synthesis flattens hk_sum into hk_core, so the path is found by its
# ends. x_d6 sits in the operand module of the section, which a hierarchical
# synthesis may keep or flatten, so both joins are tried.
set xterm u_core/u_loop.u_lf.g_four.u_xterm
set sum_ends [get_pins -quiet [list $xterm/u_select/x_d6*/D $xterm/u_select.x_d6*/D]]
if {[llength $sum_ends] == 0} {
  puts "error: no x_d6 register of the x-term section in the netlist"
  exit 1
}
foreach nco {g_tx4.u_nco g_band_b.u_nco_b} {
  set sum_starts [get_pins -quiet u_core/$nco/*/lane_x*/CLK]
  if {[llength $sum_starts] == 0} {
    puts "error: no output register of u_core/$nco in the netlist"
    exit 1
  }
  puts "\n==== band sum from $nco setup at WC"
  report_checks -from $sum_starts -to $sum_ends -path_delay max -scenes [get_scenes WC] \
    -fields {fanout slew cap} -digits 1
  puts "\n==== band sum from $nco hold at BC"
  report_checks -from $sum_starts -to $sum_ends -path_delay min -scenes [get_scenes BC] -digits 1
}

# The loop paths, with the instance names of TX4
source $::env(HK_ROOT)/syn/paths_hk_tx4.tcl

# Band sum of hk_tx4d, sourced by timing.tcl: from the NCO outputs of both bands
# through hk_sum into the first register of the x-term section
set sum_ends [get_pins -quiet u_core/u_loop.u_lf.g_four.u_xterm/x_d6*/D]
if {[llength $sum_ends] == 0} {
  puts "error: no x_d6 register of the x-term section in the netlist"
  exit 1
}
foreach port {nco_x nco_b_x} {
  set sum_inputs [get_pins -quiet u_core/g_band_b.u_sum/${port}*]
  if {[llength $sum_inputs] == 0} {
    puts "error: no $port input of u_core/g_band_b.u_sum in the netlist"
    exit 1
  }
  puts "\n==== band sum from $port setup at WC"
  report_checks -through $sum_inputs -to $sum_ends -path_delay max -scenes [get_scenes WC] \
    -fields {fanout slew cap} -digits 1
  puts "\n==== band sum from $port hold at BC"
  report_checks -through $sum_inputs -to $sum_ends -path_delay min -scenes [get_scenes BC] -digits 1
}

# Loop paths of hk_loop_slice, sourced by timing.tcl

# A flat netlist names registers u_lf.u_core.x, a hierarchical one u_lf.u_core/x
proc registers {unit name} {
  set cells [get_cells -quiet "$unit.$name*"]
  if {[llength $cells] == 0} {
    set cells [get_cells -quiet "$unit/$name*"]
  }
  return $cells
}

set base [concat [registers u_lf.u_core lf_base_sum] [registers u_lf.u_core lf_base_carry]]
set state [concat [registers u_lf.u_core state_sum] [registers u_lf.u_core state_carry]]
set resolved [registers u_lf.u_core state_res]
set flag [registers u_stab stab_restart]
if {[llength $flag] == 0} {
  # stab_overload is the same flop under its output name
  set flag [registers u_stab stab_overload]
}
set decisions [get_pins -quiet u_qz/qz_y*]
puts "\nloop registers: base [llength $base], state [llength $state],\
  resolved [llength $resolved], flag [llength $flag], decision nets [llength $decisions]"

# Without the decision nets the base-to-base path still passes hk_qz
set decision_through {}
if {[llength $decisions] > 0} {
  set decision_through [list -through $decisions]
}

set loop_paths [list \
  "quantizer loop to base" [list -from $base {*}$decision_through -to $base] \
  "quantizer loop to state" [list -from $base {*}$decision_through -to $state] \
  "stage A to flag" [list -from $state -to $flag] \
  "stage A to resolved state" [list -from $state -to $resolved] \
  "stage B to state" [list -from $resolved -to $state] \
  "stage B to base" [list -from $resolved -to $base] \
  "base to flag" [list -from $base -to $flag]]

foreach {name selection} $loop_paths {
  puts "\n==== $name, setup at WC"
  report_checks {*}$selection -path_delay max -scenes [get_scenes WC] \
    -fields {fanout slew cap} -digits 1
}

puts "\nloop summary"
foreach {name selection} $loop_paths {
  puts "-- $name"
  report_checks {*}$selection -path_delay max -scenes [get_scenes WC] \
    -format summary -digits 1
}

# Path groups of the OSC1 slot core (hk_lf_slot), sourced by stage_report.tcl.
# The registers are sorted by name into the tree results (state pair, base
# and oscillator pair, partial bases), the tree inputs (state copies in the
# products, the selected digits and words, the slot memory) and the control.

set state {}
set base {}
set part {}
set copies {}
set sel {}
set slot {}
set control {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[string match *u_prod* $name]} {
    lappend copies $cell
  } elseif {[string match *part_sum* $name] || [string match *part_carry* $name]} {
    lappend part $cell
  } elseif {[string match *state_sum* $name] || [string match *state_carry* $name]} {
    lappend state $cell
  } elseif {[string match *base_sum* $name] || [string match *base_carry* $name] \
      || [string match *osc_sum* $name] || [string match *osc_carry* $name]} {
    lappend base $cell
  } elseif {[string match *u_sel* $name] || [string match *sel_* $name]} {
    lappend sel $cell
  } elseif {[string match *slot_state* $name] || [string match *y_last* $name] \
      || [string match *y_before* $name]} {
    lappend slot $cell
  } else {
    lappend control $cell
  }
}
puts "\nslot registers: state pair [llength $state], base and oscillator pair [llength $base],\
  partial base [llength $part], state copies [llength $copies], selection [llength $sel],\
  slot memory [llength $slot], control [llength $control]"

# A missing register group would drop its paths from the report unnoticed
foreach {label cells} [list "state pair" $state "base pair" $base "partial base" $part \
  "state copy" $copies selection $sel "slot memory" $slot control $control] {
  if {[llength $cells] == 0} {
    puts "error: no $label registers in the netlist"
    exit 1
  }
}

set inputs [concat $copies $sel $slot]
set results [concat $state $base $part]
set slot_paths [list \
  "tree cycle to state" [list -from $inputs -to $state] \
  "tree cycle to base" [list -from $inputs -to $base] \
  "tree cycle to partial base" [list -from $inputs -to $part] \
  "results to slot memory and copies" [list -from $results -to [concat $slot $copies]] \
  "results to results" [list -from $results -to $results] \
  "control to registers" [list -from $control -to [all_registers -cells]] \
  "all register paths" [list -from [all_registers -cells] -to [all_registers -cells]] \
  "input ports" [list -from [all_inputs]] \
  "output ports" [list -to [all_outputs]]]

foreach {name selection} $slot_paths {
  puts "\n==== $name, setup at WC"
  report_checks {*}$selection -path_delay max -scenes [get_scenes WC] \
    -fields {fanout slew cap} -digits 1
}

puts "\nslot summary"
foreach {name selection} $slot_paths {
  puts "-- $name"
  report_checks {*}$selection -path_delay max -scenes [get_scenes WC] \
    -format summary -digits 1
}

puts "\nslot hold summary"
foreach {name selection} $slot_paths {
  puts "-- $name"
  report_checks {*}$selection -path_delay min -scenes [get_scenes BC] \
    -format summary -digits 1
}

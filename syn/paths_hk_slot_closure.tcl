# Path groups of the one-lane loop closure of OSC1 (hk_slot_closure), sourced
# by stage_report.tcl. The registers of the slot core are sorted by name into
# the tree results (state pair, base and oscillator pair, partial bases), the
# tree inputs (state copies in the products of the trees and of the base and
# partial base columns, the selected digits and words, the slot memory) and
# its control; the quantizer, the overload detector, the
# constant chain and the harness input registers are groups of their own.

set state {}
set base {}
set part {}
set copies {}
set sel {}
set slot {}
set control {}
set quantizer {}
set flag {}
set chain {}
set harness {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[string match *u_qz* $name]} {
    lappend quantizer $cell
  } elseif {[string match *u_stab* $name]} {
    lappend flag $cell
  } elseif {[string match *const_q* $name]} {
    lappend chain $cell
  } elseif {![string match *u_slot* $name]} {
    lappend harness $cell
  } elseif {[string match *u_prod* $name] || [string match *state_copy* $name]} {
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
# The base pair of the slot core is read only by the quantizer and the
# overload detector, so every path from it into the core is the quantizer
# loop. Flattening leaves no net named after the decision to pass through.
set base_pair {}
foreach cell $base {
  set name [get_full_name $cell]
  if {[string match *base_sum* $name] || [string match *base_carry* $name]} {
    lappend base_pair $cell
  }
}
puts "\nslot registers: state pair [llength $state], base and oscillator pair [llength $base],\
  partial base [llength $part], state copies [llength $copies], selection [llength $sel],\
  slot memory [llength $slot], control [llength $control], quantizer [llength $quantizer],\
  overload detector [llength $flag], constant chain [llength $chain],\
  harness inputs [llength $harness]; base pair [llength $base_pair] of the first group"

# A missing register group would drop its paths from the report unnoticed
foreach {label cells} [list "state pair" $state "base and oscillator pair" $base "partial base" $part \
  "state copy" $copies selection $sel "slot memory" $slot control $control \
  quantizer $quantizer "overload detector" $flag "constant chain" $chain \
  "harness input" $harness "base pair" $base_pair] {
  if {[llength $cells] == 0} {
    puts "error: no $label registers in the netlist"
    exit 1
  }
}

set tree_inputs [concat $copies $sel $slot]
set results [concat $state $base $part]
set core [concat $results $tree_inputs $control]
set slot_paths [list \
  "tree cycle to state" [list -from $tree_inputs -to $state] \
  "tree cycle to base" [list -from $tree_inputs -to $base] \
  "tree cycle to partial base" [list -from $tree_inputs -to $part] \
  "results to slot memory and copies" [list -from $results -to [concat $slot $copies]] \
  "results to results" [list -from $results -to $results] \
  "quantizer loop" [list -from $base_pair -to $core] \
  "base to quantizer" [list -from $base_pair -to $quantizer] \
  "quantizer to core" [list -from $quantizer -to $core] \
  "state to overload flag" [list -from [concat $state $base] -to $flag] \
  "overload restart to core" [list -from $flag -to $core] \
  "control to core" [list -from $control -to $core] \
  "constant chain to core" [list -from $chain -to $core] \
  "harness inputs to core" [list -from $harness -to $core] \
  "all register paths" [list -from [all_registers -cells] -to [all_registers -cells]]]

source $::env(HK_ROOT)/syn/slack.tcl
report_path_groups slot $slot_paths

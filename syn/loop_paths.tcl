# Named loop paths, sourced by paths_hk_loop_slice.tcl and paths_hk_loop_closure.tcl
# with the instance names of the loop units in core_unit, seg_unit, stab_unit and qz_unit

# A flat netlist joins instance names with ".", a hierarchical one keeps "/"
# at every module boundary that ABC mapped on its own, so we try each join.
# A generate block such as g_four is one more level.
proc joins {levels} {
  if {[llength $levels] == 1} {
    return $levels
  }
  set result {}
  foreach rest [joins [lrange $levels 1 end]] {
    foreach separator {. /} {
      lappend result "[lindex $levels 0]$separator$rest"
    }
  }
  return $result
}

proc registers {unit name} {
  foreach pattern [joins [concat [split $unit .] [list $name*]]] {
    set cells [get_cells -quiet $pattern]
    if {[llength $cells] > 0} {
      return $cells
    }
  }
  return {}
}

proc unit_pins {unit name} {
  foreach pattern [joins [concat [split $unit .] [list $name*]]] {
    set pins [get_pins -quiet $pattern]
    if {[llength $pins] > 0} {
      return $pins
    }
  }
  return {}
}

set base_pair [concat [registers $core_unit base_sum] \
  [registers $core_unit base_carry]]
set state_pair [concat [registers $core_unit state_sum] \
  [registers $core_unit state_carry]]
# Every product of the trees holds its own copy of the resolved state, and
# those are its only registers. The half words of the late terms and the
# decision copies sit in their own instances beside the base lanes and the
# state entries. Some of these registers take the name of a net they drive,
# so they are found by instance and not by name, and a pair register named
# after the input of its late term joins its pair.
set resolved {}
set base_half {}
set state_half {}
set base_copies {}
set state_copies {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {[string match *u_prod* $name]} {
    lappend resolved $cell
  } elseif {[string match *u_late_base*late_tree* $name]} {
    lappend base_pair $cell
  } elseif {[string match *u_late_base* $name]} {
    lappend base_half $cell
  } elseif {[string match *u_late_state*late_tree* $name]} {
    lappend state_pair $cell
  } elseif {[string match *u_late_state* $name]} {
    lappend state_half $cell
  } elseif {[string match *u_y_base* $name]} {
    lappend base_copies $cell
  } elseif {[string match *u_y_state* $name]} {
    lappend state_copies $cell
  }
}
# The late term is added after these registers, so a loop path starts at
# any of them and the quantizer loop ends at the decision copies
set base [concat $base_pair $base_half $base_copies]
set state [concat $state_pair $state_half $state_copies]
set flag [registers $stab_unit stab_restart]
if {[llength $flag] == 0} {
  # stab_overload is the same flop under its output name
  set flag [registers $stab_unit stab_overload]
}
set restart {}
foreach name {set_pre swap load_d3 seg_rv_d} {
  set restart [concat $restart [registers $seg_unit $name]]
}
set masks {}
foreach name {tree_even keep_ dec_inc_d3 state_dec_inc_d3 base_pair_d3 state_pair_d3 \
  r_digits_d3 f_digits_d3 base_fixed_d3 state_fixed_d3} {
  set masks [concat $masks [registers $core_unit $name]]
}
set decisions [unit_pins $qz_unit qz_y]
puts "\nloop registers: base [llength $base] (pair [llength $base_pair],\
  half words [llength $base_half], decision copies [llength $base_copies]),\
  state [llength $state] (pair [llength $state_pair], half words [llength $state_half],\
  decision copies [llength $state_copies]), resolved [llength $resolved],\
  flag [llength $flag], restart [llength $restart], masks [llength $masks],\
  decision nets [llength $decisions]"

# A missing register group would drop its paths from the report unnoticed
foreach {label cells} [list "base pair" $base_pair "base half word" $base_half \
  "base decision copy" $base_copies "state pair" $state_pair \
  "state half word" $state_half "state decision copy" $state_copies \
  resolved $resolved flag $flag restart $restart masks $masks] {
  if {[llength $cells] == 0} {
    puts "error: no $label registers in the netlist"
    exit 1
  }
}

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
  "base to flag" [list -from $base -to $flag] \
  "restart control to masks" [list -from $restart -to $masks] \
  "restart control to trees" [list -from [concat $restart $masks] -to [concat $base $state]] \
  "restart control to flag" [list -from [concat $restart $masks] -to $flag] \
  "overload restart to trees" [list -from $flag -to [concat $base $state]]]

source $::env(HK_ROOT)/syn/slack.tcl
report_path_groups loop $loop_paths

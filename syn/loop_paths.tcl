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

set base [concat [registers $core_unit lf_base_sum] \
  [registers $core_unit lf_base_carry]]
set state [concat [registers $core_unit state_sum] \
  [registers $core_unit state_carry]]
if {[llength $state] == 0} {
  # The chain state flops can take the name of the output they drive
  set state [concat [registers $core_unit lf_state_sum] \
    [registers $core_unit lf_state_carry]]
}
# Every product of the trees holds its own copy of the resolved state, and
# those are its only registers. Some copies take the name of a net they
# drive, so they are found by instance and not by name.
set resolved {}
foreach cell [all_registers -cells] {
  if {[string match *u_prod* [get_full_name $cell]]} {
    lappend resolved $cell
  }
}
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
puts "\nloop registers: base [llength $base], state [llength $state],\
  resolved [llength $resolved], flag [llength $flag], restart [llength $restart],\
  masks [llength $masks], decision nets [llength $decisions]"

# A missing register group would drop its paths from the report unnoticed
foreach {label cells} [list base $base state $state resolved $resolved flag $flag \
  restart $restart masks $masks] {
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
  "overload restart to trees" [list -from $flag -to [concat $base $state]]]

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

puts "\nloop hold summary"
foreach {name selection} $loop_paths {
  puts "-- $name"
  report_checks {*}$selection -path_delay min -scenes [get_scenes BC] \
    -format summary -digits 1
}

# Slack helpers of the layout reports, sourced by layout_checks.tcl,
# stage_report.tcl, congestion_nets.tcl and the path group files

# The bus of a register, port or pin: the leading escape, the cell suffix of
# Yosys, the pin and every bit or generate index are left out, so the bits of
# one bus and the copies of one generate loop share one name
proc register_group {name} {
  regsub {^\\} $name {} name
  regsub {(\$_[A-Z0-9_]+_)?(/[A-Z]+)?$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

# Worst and total negative slack of one corner, from the worst path per endpoint
proc corner_slack {corner delay to} {
  set args [list -path_delay $delay -scenes [get_scenes $corner] \
    -group_path_count 1000000 -endpoint_path_count 1]
  if {$to ne ""} {
    lappend args -to $to
  }
  set worst ""
  set total 0.0
  set endpoints 0
  foreach path [find_timing_paths {*}$args] {
    set slack [sta::time_sta_ui [$path slack]]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
    incr endpoints
  }
  if {$worst eq ""} {
    return "- 0.0 0"
  }
  return [format "%.2f %.2f %d" $worst $total $endpoints]
}

# Named path groups, a dict-like list of name and report_checks selection:
# each group's worst setup path in full, then a setup summary at WC and a
# hold summary at BC headed "<label> summary" and "<label> hold summary"
proc report_path_groups {label groups} {
  foreach {name selection} $groups {
    puts "\n==== $name, setup at WC"
    report_checks {*}$selection -path_delay max -scenes [get_scenes WC] \
      -fields {fanout slew cap} -digits 1
  }
  puts "\n$label summary"
  foreach {name selection} $groups {
    puts "-- $name"
    report_checks {*}$selection -path_delay max -scenes [get_scenes WC] \
      -format summary -digits 1
  }
  puts "\n$label hold summary"
  foreach {name selection} $groups {
    puts "-- $name"
    report_checks {*}$selection -path_delay min -scenes [get_scenes BC] \
      -format summary -digits 1
  }
}

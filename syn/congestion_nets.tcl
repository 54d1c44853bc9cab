# Nets and instances under the global route's overflow, for a layout whose
# global route failed. HK_NETS names a file of nets (from congestion_summary.py
# --nets). For each net we give its driver and the registers that start and end
# its paths, because the combinational cells and nets of a flat netlist carry
# no hierarchy in their names. The instance positions go to
# hk_instances.txt for congestion_summary.py --instances.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_1_grt-failed.odb 4_cts.sdc

source $::env(HK_ROOT)/syn/slack.tcl

proc register_groups {pins} {
  set groups [dict create]
  foreach pin $pins {
    set inst [get_cells -quiet -of_objects $pin]
    if {$inst eq ""} {
      set key "port [register_group [get_full_name $pin]]"
    } else {
      set key [register_group [get_full_name $inst]]
    }
    dict incr groups $key
  }
  return $groups
}

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/hk_instances.txt w]
foreach inst [$block getInsts] {
  set box [$inst getBBox]
  set scale [[ord::get_db_tech] getDbUnitsPerMicron]
  puts $out [format "%s %s %.2f %.2f" [$inst getName] [[$inst getMaster] getName] \
    [expr {([$box xMin] + [$box xMax]) / 2.0 / $scale}] [expr {([$box yMin] + [$box yMax]) / 2.0 / $scale}]]
}
close $out

set pairs [dict create]
set file [open $::env(HK_NETS)]
set names [split [string trim [read $file]] "\n"]
close $file
puts "\nnets under the overflow: driver, loads, registers at the start and end of their paths"
foreach name $names {
  set net [get_nets -quiet $name]
  if {$net eq ""} {
    puts "$name: not in the netlist"
    continue
  }
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  set loads [llength [get_pins -quiet -of_objects $net -filter "direction == input"]]
  if {[llength $drivers] == 0} {
    set from [register_groups [get_ports -quiet -of_objects $net]]
    set driver "port"
    set to [register_groups [get_fanout -from [get_ports -of_objects $net] -endpoints_only -flat]]
  } else {
    set pin [lindex $drivers 0]
    set cell [get_cells -of_objects $pin]
    set driver "[get_full_name $cell] ([get_property $cell ref_name])"
    set inputs [get_pins -quiet -of_objects $cell -filter "direction == input"]
    set from [register_groups [get_fanin -to $inputs -startpoints_only -flat]]
    set to [register_groups [get_fanout -from $pin -endpoints_only -flat]]
  }
  puts "$name: driver $driver, $loads loads"
  puts "  from [dict keys $from]"
  puts "  to [dict keys $to]"
  foreach start [dict keys $from] {
    foreach end [dict keys $to] {
      dict incr pairs "$start -> $end"
    }
  }
}

puts "\nregister groups joined by the nets under the overflow, most nets first"
foreach {pair count} [lsort -stride 2 -index 1 -integer -decreasing $pairs] {
  puts [format "%6d  %s" $count $pair]
}
puts "\ncongestion nets end"

# Timing of one stage of a layout, with estimated wires: the worst slack at
# both corners, the clock skew, the loop path groups of the design where it
# has them (syn/paths_<design>.tcl), and the hold misses grouped by where
# they start. HK_STAGE names the snapshot: 3_place (ideal clock),
# 4_1_pre_repair_hold_setup (clock tree, before the flow's timing repair) or
# 4_1_cts (after it). The text goes to reports/<...>/hk_stage_<stage>.txt.

source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(HK_STAGE)
set sdc $stage
if {$stage eq "4_1_cts"} {
  set sdc 4_cts
}
load_design $stage.odb $sdc.sdc
source $::env(HK_ROOT)/syn/slack.tcl

estimate_parasitics -placement
if {$stage ne "3_place"} {
  set_propagated_clock [all_clocks]
}

set block [ord::get_db_block]
set cells 0
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "CORE"} {
    continue
  }
  incr cells
  if {[string match hold* [$inst getName]]} {
    incr hold_buffers
  }
}
set registers [llength [all_registers -cells]]
puts "\nstage $stage: core cells $cells, registers $registers, hold buffers $hold_buffers"
foreach corner {WC BC} {
  puts "setup $corner [corner_slack $corner max {}]"
  puts "hold $corner [corner_slack $corner min {}]"
}
if {$stage ne "3_place"} {
  report_clock_skew -setup -scenes [get_scenes WC] -digits 1
  report_clock_skew -hold -scenes [get_scenes BC] -digits 1
  report_clock_latency -scenes [get_scenes BC] -digits 1
}

# Hold misses at BC by the start of their path: an input port, or a
# register bus with its bit and generate indices left out
set starts [dict create]
set misses 0
foreach path [find_timing_paths -path_delay min -scenes [get_scenes BC] \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0] {
  set pin [get_property $path startpoint]
  set name [get_full_name $pin]
  if {[llength [get_ports -quiet $name]] > 0} {
    set key "port [register_group $name]"
  } else {
    set key "register [register_group $name]"
  }
  set slack [sta::time_sta_ui [$path slack]]
  if {[dict exists $starts $key]} {
    lassign [dict get $starts $key] count worst
    dict set starts $key [list [expr {$count + 1}] [expr {min($worst, $slack)}]]
  } else {
    dict set starts $key [list 1 $slack]
  }
  incr misses
}
puts "\nhold misses at BC by start: $misses endpoints"
dict for {key value} $starts {
  lassign $value count worst
  puts [format "  %-60s %7d endpoints, worst %.1f ps" $key $count $worst]
}

puts "\n==== worst hold paths at BC"
report_checks -path_delay min -scenes [get_scenes BC] -group_path_count 3 \
  -fields {slew cap fanout} -digits 1
puts "\n==== worst setup path at WC"
report_checks -path_delay max -scenes [get_scenes WC] -fields {slew cap fanout} -digits 1

set extra_paths $::env(HK_ROOT)/syn/paths_$::env(DESIGN_NAME).tcl
if {[file exists $extra_paths]} {
  source $extra_paths
}
puts "\nstage report end"

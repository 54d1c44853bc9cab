# Pre-placement timing of a synthesized netlist at the WC and BC corners

define_corners WC BC
foreach lib $::env(HK_WC_LIBS) { read_liberty -corner WC $lib }
# The macro Liberty has one corner and is read for both, which OpenSTA
# accepts with a warning that the library already exists.
foreach lib $::env(HK_BC_LIBS) { read_liberty -corner BC $lib }
read_verilog $::env(HK_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(HK_ROOT)/syn/constraint.sdc

# The reset net has no buffer tree before placement, so its recovery and
# removal checks are left for the placed design.
set sta_recovery_removal_checks_enabled 0

# Path groups
set register_clocks [all_registers -clock_pins]
set register_data [all_registers -data_pins]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
group_path -name in2reg -from $data_inputs -to $register_data
group_path -name reg2out -from $register_clocks -to [all_outputs]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name reg2reg -from $register_clocks -to $register_data
set path_groups {reg2reg in2reg reg2out in2out}

# Path ends are freed by the next search, so read them out at once
proc worst_path {group delay corner} {
  set paths [find_timing_paths -path_group $group -path_delay $delay \
    -scenes [get_scenes $corner] -group_path_count 1]
  if {[llength $paths] == 0} {
    return {- -}
  }
  set path [lindex $paths 0]
  return [list [format %.1f [sta::time_sta_ui [$path slack]]] \
    [get_full_name [$path pin]]]
}

# Worst paths
foreach group $path_groups {
  puts "\n==== $group setup at WC"
  report_checks -path_group $group -path_delay max -scenes [get_scenes WC] \
    -group_path_count 1 -fields {fanout slew cap} -digits 1
  puts "\n==== $group hold at BC"
  report_checks -path_group $group -path_delay min -scenes [get_scenes BC] \
    -group_path_count 1 -digits 1
}

# Worst setup path into each unit
set unit_pins [dict create]
foreach pin $register_data {
  # hk_core, its build and band blocks and the loop wrapper are looked through,
  # and hk_lf is split into its sections
  set levels [split [get_full_name $pin] ./]
  while {[lindex $levels 0] in {u_core g_tx4 g_osc1 g_band_b u_loop}} {
    set levels [lrange $levels 1 end]
  }
  set unit [lindex $levels 0]
  # The sections of hk_lf sit in a generate block (g_four or g_one)
  if {$unit eq "u_lf" && [string match g_* [lindex $levels 1]]} {
    set levels [lreplace $levels 1 1]
  }
  if {$unit eq "u_lf" && [string match u_* [lindex $levels 1]]} {
    set unit "u_lf.[lindex $levels 1]"
  }
  if {[string match u_* $unit]} {
    dict lappend unit_pins $unit $pin
  }
}
proc report_units {unit_pins heading} {
  foreach unit [lsort [dict keys $unit_pins]] {
    puts [format $heading $unit]
    report_checks -to [dict get $unit_pins $unit] -path_delay max \
      -scenes [get_scenes WC] -format summary -digits 1
  }
}
report_units $unit_pins "\n==== %s setup at WC"

# Named paths of this design
set extra_paths $::env(HK_ROOT)/syn/paths_$::env(DESIGN_NAME).tcl
if {[file exists $extra_paths]} {
  source $extra_paths
}

# Summary
proc report_summary {title path_groups} {
  puts "\n$title"
  puts [format "%-8s %12s %12s  %s" group "setup WC" "hold BC" "worst setup endpoint"]
  foreach group $path_groups {
    lassign [worst_path $group max WC] setup endpoint
    lassign [worst_path $group min BC] hold
    puts [format "%-8s %12s %12s  %s" $group $setup $hold $endpoint]
  }
}
report_summary summary $path_groups
# A hierarchical netlist counts only its top level here; synth_stat.txt has every module
puts "top-level cells: [llength [get_cells *]]"

# The synchronized reset of a whole build leaves one cell and reaches every
# register before the reset tree is built, so its paths hide the logic. A
# second summary leaves the cell that drives it out of timing.
set reset_nets [get_nets -quiet {core_rst_n u_core.core_rst_n u_core/core_rst_n}]
if {[llength $reset_nets] > 0} {
  set reset_cells {}
  foreach pin [get_pins -quiet -of_objects $reset_nets] {
    if {[get_property $pin direction] eq "output" && [get_property $pin is_hierarchical] == 0} {
      lappend reset_cells [get_cells -of_objects $pin]
    }
  }
  if {[llength $reset_cells] == 0} {
    # A hierarchical netlist keeps the driver inside the synchronizer
    set reset_cells [get_cells -quiet {u_rst_sync/* u_rst_sync.* u_core/u_rst_sync/* u_core.u_rst_sync.*}]
  }
  if {[llength $reset_cells] == 0} {
    puts "error: no driver of core_rst_n in the netlist"
    exit 1
  }
  foreach cell $reset_cells {
    set_disable_timing $cell
  }
  report_summary "summary without the synchronized reset\
    (disabled: [join [lmap cell $reset_cells {get_full_name $cell}] {, }])" $path_groups
  report_units $unit_pins "-- %s"
}

# Synthesis report at the slow corner

set unit $::env(DESIGN_NAME)

# Stop on a missing netlist, so that no figure is reported unread
foreach path [list $::env(RESULTS_DIR)/1_synth.odb $::env(RESULTS_DIR)/1_synth.sdc] {
  if {![file readable $path]} {
    puts "synth: FAIL, $unit has no [file tail $path]"
    exit 1
  }
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count cells and area, macros apart
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
set macro_count [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    set owner [lindex [split [$inst getName] "."] 0]
    dict incr macro_count "$owner [$master getName]"
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
if {$cells == 0} {
  puts "synth: FAIL, $unit has no standard cells"
  exit 1
}
puts [format "synth: %s standard cells %d, area %.0f um2" $unit $cells $cell_area]
dict for {key count} $macro_count {
  lassign $key owner name
  puts [format "synth: %s macro %s x %d in %s" $unit $name $count $owner]
}
puts [format "synth: %s macros %d, macro area %.0f um2, total area %.0f um2" \
  $unit $macros $macro_area [expr {$cell_area + $macro_area}]]

# Buffer the ports and the high-fanout nets by gain, because synthesis leaves
# nets of several hundred loads on one small driver. No wire load is applied,
# so the slack estimates the logic alone.
set_dont_use $::env(DONT_USE_CELLS)
buffer_ports
repair_design -pre_placement -buffer_gain 4.0

# Time data paths only
# Asynchronous reset pins are left out because the reset tree is built in the
# layout flow, which times them.
set paths [find_timing_paths -path_delay max -scenes WC -path_group clk \
  -group_path_count 3 -sort_by_slack]
if {[llength $paths] == 0} {
  puts "synth: FAIL, no constrained path found in $unit"
  exit 1
}
set worst [get_property [lindex $paths 0] slack]
puts [format "synth: %s worst setup slack at WC %.0f ps (period 2604 ps)" $unit $worst]
foreach path $paths {
  puts [format "synth: %s path %s -> %s slack %.0f ps" $unit \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] \
    [get_property $path slack]]
}

# Sum the slack of failing endpoints
set failing [find_timing_paths -path_delay max -scenes WC -path_group clk \
  -group_path_count 1000000 -slack_max -0.001]
set tns 0.0
foreach path $failing {
  set tns [expr {$tns + [get_property $path slack]}]
}
puts [format "synth: %s total negative setup slack at WC %.0f ps over %d endpoints" \
  $unit $tns [llength $failing]]
puts [format "synth: summary %s %d %.0f %d %.0f %.0f %.0f" $unit $cells $cell_area \
  $macros $macro_area $worst $tns]
if {[llength $failing] > 0} {
  puts "synth: FAIL, $unit has [llength $failing] endpoints with negative setup slack at WC"
  exit 1
}
puts "synth: PASS, $unit meets 2604 ps at WC before placement"

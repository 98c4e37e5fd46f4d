# Sign-off checks of a routed unit at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set unit $::env(DESIGN_NICKNAME)
set block [ord::get_db_block]
set failures 0

# Count cells and area
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP"} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts [format "pnr: %s cells %d, macros %d, area %.0f um2" $unit $cells $macros $area]

# Find signal nets without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "pnr: $unit unrouted nets $unrouted"
if {$unrouted > 0} {
  incr failures
}

# Count router violations
set violations 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts "pnr: $unit has no router report $drc_file"
  incr failures
} else {
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr violations
    }
  }
  close $handle
}
puts "pnr: $unit router violations $violations"
if {$violations > 0} {
  incr failures
}

# Check setup and hold at each corner
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "pnr: $unit has no constrained $check path at $corner"
      incr failures
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    puts [format "pnr: %s worst %s slack at %s %.1f ps, %s -> %s" $unit $check $corner \
      $slack [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    if {$slack < 0} {
      incr failures
    }
  }
}

if {$failures > 0} {
  puts "pnr: FAIL, $unit has $failures failed checks"
  exit 1
}
puts "pnr: PASS, $unit"

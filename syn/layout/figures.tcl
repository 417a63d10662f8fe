# Layout figures of each corner

set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_file w]

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no $check path at corner $corner"
    }
    set path [lindex $paths 0]
    puts $figures [format "%s_slack %s %.1f" $check $corner [get_property $path slack]]
    puts $figures [format "%s_path %s %s %s" $check $corner \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# Nets with pins but no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "unrouted_nets $unrouted"

# Cells, area and utilization, fillers and taps apart
set cells 0
set macros 0
set area 0.0
set units [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match *WELLTAP* $type]} {
    continue
  }
  if {[$master isFiller]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight] / ($units * $units)}]
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / ($units * $units)}]
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures [format "area %.1f" $area]
puts $figures [format "core_area %.1f" $core_area]
puts $figures [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

close $figures
puts "figures in $figures_file"

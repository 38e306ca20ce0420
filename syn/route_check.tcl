# Sign-off checks of a routed unit, run through the flow's `make run`
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Extracted parasitics and the built clock tree. Reset paths are timed here.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report $::env(REPORTS_DIR)/vb_route.rpt
set out [open $report w]

# Setup and hold at both corners
foreach corner {WC BC} {
  foreach {check name} {max setup min hold} {
    set ends [find_timing_paths -path_delay $check -corner $corner \
      -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      error "no $name path at $corner"
    }
    set failing 0
    foreach path_end $ends {
      if { [get_property $path_end slack] < 0 } {
        incr failing
      }
    }
    set worst [lindex $ends 0]
    puts $out [format "%s %s slack %.1f failing %d start %s end %s" \
      $corner $name [get_property $worst slack] $failing \
      [get_full_name [get_property $worst startpoint]] \
      [get_full_name [get_property $worst endpoint]]]
  }
}

# Signal nets with more than one pin and no routed wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# Logic cells and their area, fill, taps and decaps left out
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { [is_physical_only_master $master] } {
    continue
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
puts $out [format "cells %d macros %d area %.1f core %.1f" $cells $macros $area $core_area]
puts $out "end"
close $out

# Worst paths in full for reading
set paths_file $::env(REPORTS_DIR)/vb_route_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} > $paths_file
report_checks -path_delay min -corner BC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} >> $paths_file

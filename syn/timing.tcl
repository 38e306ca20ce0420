# Timing of the synthesized netlist before placement, run through the flow's
# `make run` so that both corners' Liberty files are loaded
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/vb_timing.rpt
set paths_file $::env(REPORTS_DIR)/vb_timing_paths.rpt
set out [open $report w]

# The reset net into the registers is buffered only at placement, so until
# then its slew and delay mean nothing, and we take it as ideal. Paths from
# i_rst_n to output ports stay timed.
set_false_path -from [get_ports i_rst_n] -to [all_registers -data_pins]

# Worst path and count of failing endpoints, and for the full build the worst
# path ending in each unit
set full [expr { $::env(DESIGN_NAME) eq "vb_top" }]
set parts [dict create]
foreach {corner check} {WC max BC min} {
  set ends [find_timing_paths -path_delay $check -corner $corner \
    -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    error "no $check path at $corner"
  }
  set failing 0
  foreach path_end $ends {
    set slack [get_property $path_end slack]
    if { $slack < 0 } {
      incr failing
    }
    if { $full && $check eq "max" } {
      set end [get_full_name [get_property $path_end endpoint]]
      set part [lindex [split $end /] 0]
      if { $part eq $end } {
        set part top
      }
      if { ![dict exists $parts $part] } {
        dict set parts $part [list $slack [get_full_name [get_property $path_end startpoint]] $end]
      }
    }
  }
  set worst [lindex $ends 0]
  puts $out [format "%s %s slack %.1f start %s end %s failing %d" \
    $corner $check [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] \
    [get_full_name [get_property $worst endpoint]] $failing]
}

# Cells and macros of each unit of the full build
set block [ord::get_db_block]
if { $full } {
  set cells [dict create]
  set macro_count [dict create]
  foreach inst [$block getInsts] {
    set name [string map {\\ ""} [$inst getName]]
    set part [lindex [split $name /] 0]
    if { $part eq $name } {
      set part top
    }
    dict incr cells $part
    dict incr macro_count $part [expr { [[$inst getMaster] isBlock] ? 1 : 0 }]
  }
  dict for {part count} $cells {
    if { [dict exists $parts $part] } {
      lassign [dict get $parts $part] slack start end
      puts $out [format "part %s cells %d macros %d slack %.1f start %s end %s" \
        $part $count [dict get $macro_count $part] $slack $start $end]
    } else {
      puts $out [format "part %s cells %d macros %d slack none" \
        $part $count [dict get $macro_count $part]]
    }
  }
}

# Macros
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    puts $out "macro [$inst getName] [$master getName]"
  }
}
puts $out "end"
close $out

# Worst setup paths in full for reading
report_checks -path_delay max -corner WC -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout cap slew} > $paths_file

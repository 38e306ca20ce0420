# Timing of the synthesized netlist before placement, run through the flow's
# `make run` so that both corners' Liberty files are loaded
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/vb_timing.rpt
set paths_file $::env(REPORTS_DIR)/vb_timing_paths.rpt
set out [open $report w]

# Reset tree. Synthesis leaves i_rst_n as one net from the port to every
# module that uses it, and the flow buffers it only at placement. We buffer
# it here with BUFx4 cells of at most 16 loads each, so reset paths are timed
# through a tree like any other net before placement and need no exception.
set block [ord::get_db_block]
set reset_fanout 16
set reset_master [[ord::get_db] findMaster BUFx4_ASAP7_75t_R]
set reset_net [$block findNet i_rst_n]
if { $reset_net eq "NULL" } {
  error "no i_rst_n net"
}
set sinks [$reset_net getITerms]
set reset_loads [llength $sinks]
set reset_buffers 0
set reset_levels 0
while { [llength $sinks] > $reset_fanout } {
  set parents {}
  for {set first 0} {$first < [llength $sinks]} {incr first $reset_fanout} {
    set inst [odb::dbInst_create $block $reset_master vb_reset_tree_$reset_buffers]
    set net [odb::dbNet_create $block vb_reset_tree_$reset_buffers]
    incr reset_buffers
    foreach iterm [lrange $sinks $first [expr {$first + $reset_fanout - 1}]] {
      $iterm disconnect
      $iterm connect $net
    }
    [$inst findITerm Y] connect $net
    lappend parents [$inst findITerm A]
  }
  foreach iterm $parents {
    $iterm connect $reset_net
  }
  set sinks $parents
  incr reset_levels
}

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

# Reset paths through the tree, hold at the fast corner
set ends [find_timing_paths -from [get_ports i_rst_n] -path_delay min -corner BC \
  -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
if { [llength $ends] == 0 } {
  error "no reset path at BC"
}
set failing 0
foreach path_end $ends {
  if { [get_property $path_end slack] < 0 } {
    incr failing
  }
}
set worst [lindex $ends 0]
puts $out [format "reset tree loads %d buffers %d levels %d" \
  $reset_loads $reset_buffers $reset_levels]
puts $out [format "reset BC min slack %.1f start %s end %s failing %d" \
  [get_property $worst slack] [get_full_name [get_property $worst startpoint]] \
  [get_full_name [get_property $worst endpoint]] $failing]

# Cells and macros of each unit of the full build, and the area of all cells
set dbu [$block getDbUnitsPerMicron]
set area 0.0
set cells [dict create]
set macro_count [dict create]
foreach inst [$block getInsts] {
  set name [string map {\\ ""} [$inst getName]]
  if { [string match vb_reset_* $name] } {
    continue
  }
  set master [$inst getMaster]
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  set part [lindex [split $name /] 0]
  if { $part eq $name } {
    set part top
  }
  dict incr cells $part
  dict incr macro_count $part [expr { [$master isBlock] ? 1 : 0 }]
}
if { $full } {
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

# Worst setup paths in full for reading
report_checks -path_delay max -corner WC -group_path_count 20 \
  -endpoint_path_count 1 -fields {fanout cap slew} > $paths_file

# Reset wire across the core. The tree has no wire, like every net before
# placement, but the reset must still cross the core from its pin to the far
# corner. We take the pin at the middle of one edge, a square core at the
# configured utilization, and a chain of BUFx12f repeaters 100 um apart on
# the platform's signal wire in front of the tree, the fastest of the
# platform's buffers and spacings we tried. Only setup is timed with it,
# because the nearest register can sit next to the pin.
set rc_file [open $::env(SET_RC_TCL)]
set rc_text [read $rc_file]
close $rc_file
if { ![regexp {set_wire_rc -signal -resistance (\S+) -capacitance (\S+)} $rc_text \
  -> wire_res wire_cap] } {
  error "no signal wire RC in $::env(SET_RC_TCL)"
}
set core_side [expr { sqrt($area * 100.0 / $::env(CORE_UTILIZATION)) }]
set span [expr { 1.5 * $core_side }]
set segment 100.0
set repeaters [expr { int(ceil($span / $segment)) }]
set repeater_master [[ord::get_db] findMaster BUFx12f_ASAP7_75t_R]
set tree_top [$reset_net getITerms]
set driver_net $reset_net
for {set index 0} {$index < $repeaters} {incr index} {
  set inst [odb::dbInst_create $block $repeater_master vb_reset_wire_$index]
  set net [odb::dbNet_create $block vb_reset_wire_$index]
  [$inst findITerm A] connect $driver_net
  [$inst findITerm Y] connect $net
  set driver_net $net
}
foreach iterm $tree_top {
  $iterm disconnect
  $iterm connect $driver_net
}

# Each segment as a pi model with its Elmore delay
set half_cap [expr { 0.5 * $wire_cap * $segment }]
set wire_delay [expr { $wire_res * $segment * $half_cap }]
for {set index 0} {$index < $repeaters} {incr index} {
  set driver [get_pins vb_reset_wire_$index/Y]
  sta::set_pi_model $driver $half_cap [expr { $wire_res * $segment }] $half_cap
  foreach pin [get_pins -of_objects [get_nets vb_reset_wire_$index] -filter "direction == input"] {
    sta::set_elmore $driver $pin $wire_delay
  }
}

# Worst reset path to a register through the wire
set ends [find_timing_paths -from [get_ports i_rst_n] -to [all_registers -data_pins] \
  -path_delay max -corner WC -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
if { [llength $ends] == 0 } {
  error "no reset path to a register at WC"
}
set failing 0
foreach path_end $ends {
  if { [get_property $path_end slack] < 0 } {
    incr failing
  }
}
set worst [lindex $ends 0]
puts $out [format "reset WC max slack %.1f start %s end %s failing %d span %.0f repeaters %d" \
  [get_property $worst slack] [get_full_name [get_property $worst startpoint]] \
  [get_full_name [get_property $worst endpoint]] $failing $span $repeaters]
puts $out "end"
close $out

# Worst reset path with the wire for reading
report_checks -from [get_ports i_rst_n] -to [all_registers -data_pins] -path_delay max \
  -corner WC -fields {fanout cap slew} >> $paths_file

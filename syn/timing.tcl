# Timing of the synthesized netlist before placement, run through the flow's
# `make run` so that both corners' Liberty files are loaded
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Endpoints with negative slack among the given path ends
proc failing_count { ends } {
  set failing 0
  foreach path_end $ends {
    if { [get_property $path_end slack] < 0 } {
      incr failing
    }
  }
  return $failing
}

set report $::env(REPORTS_DIR)/vb_timing.rpt
set paths_file $::env(REPORTS_DIR)/vb_timing_paths.rpt
set out [open $report w]

# Reset nets. The port i_rst_n reaches the pin stage of the reset pipeline
# and the port gates of vb_top, and each register of the pipeline drives the
# reset of one unit. Synthesis leaves each as one net and the flow buffers
# them only at placement, so we buffer every one with more than 16 loads here
# with BUFx4 cells, and reset paths are timed through trees like any other
# path. A unit built alone has no pipeline, and its port i_rst_n takes the
# place of its pipeline register.
set block [ord::get_db_block]
set reset_fanout 16
set reset_master [[ord::get_db] findMaster BUFx4_ASAP7_75t_R]
set reset_buffers 0

proc output_net { inst } {
  foreach iterm [$inst getITerms] {
    if { [$iterm isOutputSignal] && [$iterm getNet] ne "NULL" } {
      return [$iterm getNet]
    }
  }
  error "no output net on [$inst getName]"
}

# Returns the number of levels built
proc build_tree { net } {
  global block reset_fanout reset_master reset_buffers
  set sinks [$net getITerms]
  set driver {}
  foreach iterm $sinks {
    if { [$iterm isOutputSignal] } {
      set driver $iterm
    }
  }
  set sinks [lsearch -all -inline -not -exact $sinks $driver]
  set levels 0
  while { [llength $sinks] > $reset_fanout } {
    set parents {}
    for {set first 0} {$first < [llength $sinks]} {incr first $reset_fanout} {
      set inst [odb::dbInst_create $block $reset_master vb_reset_tree_$reset_buffers]
      set branch [odb::dbNet_create $block vb_reset_tree_$reset_buffers]
      incr reset_buffers
      foreach iterm [lrange $sinks $first [expr {$first + $reset_fanout - 1}]] {
        $iterm disconnect
        $iterm connect $branch
      }
      [$inst findITerm Y] connect $branch
      lappend parents [$inst findITerm A]
    }
    foreach iterm $parents {
      $iterm connect $net
    }
    set sinks $parents
    incr levels
  }
  return $levels
}

set reset_net [$block findNet i_rst_n]
if { $reset_net eq "NULL" } {
  error "no i_rst_n net"
}

# Pipeline registers, told apart by what drives them
set pin_stage {}
set unit_stages {}
foreach inst [$block getInsts] {
  if { ![string match u_reset_pipe* [$inst getName]] || ![[$inst getMaster] isSequential] } {
    continue
  }
  set from_pin 0
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] && [$iterm getNet] eq $reset_net } {
      set from_pin 1
    }
  }
  if { $from_pin } {
    lappend pin_stage $inst
  } else {
    lappend unit_stages $inst
  }
}
set pipelined [expr { [llength $unit_stages] > 0 }]
if { $pipelined && [llength $pin_stage] != 1 } {
  error "[llength $pin_stage] pin stages in the reset pipeline"
}

# Loads of each reset net before buffering, kept to find the unit it serves
set reset_nets [list $reset_net]
foreach inst $unit_stages {
  lappend reset_nets [output_net $inst]
}
if { $pipelined } {
  lappend reset_nets [output_net [lindex $pin_stage 0]]
}
set reset_loads 0
set original_loads [dict create]
foreach net $reset_nets {
  set loads {}
  foreach iterm [$net getITerms] {
    if { [$iterm isInputSignal] } {
      lappend loads [$iterm getInst]
    }
  }
  dict set original_loads [$net getName] $loads
  incr reset_loads [llength $loads]
}
set reset_levels 0
foreach net $reset_nets {
  set levels [build_tree $net]
  if { $levels > $reset_levels } {
    set reset_levels $levels
  }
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

# Reset paths through the trees, hold at the fast corner, from the port and
# from every pipeline register
set reset_starts [get_ports i_rst_n]
foreach inst [concat $pin_stage $unit_stages] {
  set cell [get_cells [$inst getName]]
  if { [llength $cell] != 1 } {
    error "no timing cell for [$inst getName]"
  }
  lappend reset_starts $cell
}
set ends [find_timing_paths -from $reset_starts -path_delay min -corner BC \
  -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
if { [llength $ends] == 0 } {
  error "no reset path at BC"
}
set failing [failing_count $ends]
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

# Reset wires. The trees have no wire, like every net before placement, but
# two kinds of reset net must cross a distance that no net before placement
# does. The net from the pin stage runs to the register of every unit, so we
# time it across the core, from a pin at the middle of one edge of a square
# core at the configured utilization to the far corner (1.5 times the side).
# The net of a unit's register must reach every flop of the unit, so we time
# it from the middle of a square of the unit's area at the same utilization
# to a corner (one side). A unit's area is the summed area of the cells and
# macros whose instance names lie under the unit's instance (its first u_
# name, with the branch), and a unit built alone takes its whole area. Each
# wire is a chain of BUFx12f repeaters 100 um apart on the platform's signal
# wire, the fastest of the platform's buffers and spacings we tried. Only
# setup is timed with the wires, because the nearest load can sit next to its
# driver.
set rc_file [open $::env(SET_RC_TCL)]
set rc_text [read $rc_file]
close $rc_file
if { ![regexp {set_wire_rc -signal -resistance (\S+) -capacitance (\S+)} $rc_text \
  -> wire_res wire_cap] } {
  error "no signal wire RC in $::env(SET_RC_TCL)"
}
set segment 100.0
set half_cap [expr { 0.5 * $wire_cap * $segment }]
set wire_delay [expr { $wire_res * $segment * $half_cap }]
set repeater_master [[ord::get_db] findMaster BUFx12f_ASAP7_75t_R]
set repeater_count 0

proc input_loads { net } {
  set loads {}
  foreach iterm [$net getITerms] {
    if { [$iterm isInputSignal] } {
      lappend loads $iterm
    }
  }
  return $loads
}

proc wire_span { cell_area } {
  return [expr { sqrt($cell_area * 100.0 / $::env(CORE_UTILIZATION)) }]
}

# Puts a repeated wire of the given span between a net and some of its loads,
# each segment a pi model with its Elmore delay. Returns the repeater count.
proc insert_wire { net loads span } {
  global block repeater_master repeater_count segment half_cap wire_res wire_delay
  set repeaters [expr { max(1, int(ceil($span / $segment))) }]
  set first $repeater_count
  set driver_net $net
  for {set index 0} {$index < $repeaters} {incr index} {
    set name vb_reset_wire_$repeater_count
    incr repeater_count
    set inst [odb::dbInst_create $block $repeater_master $name]
    set wire [odb::dbNet_create $block $name]
    [$inst findITerm A] connect $driver_net
    [$inst findITerm Y] connect $wire
    set driver_net $wire
  }
  foreach iterm $loads {
    $iterm disconnect
    $iterm connect $driver_net
  }
  for {set index $first} {$index < $repeater_count} {incr index} {
    set driver [get_pins vb_reset_wire_$index/Y]
    sta::set_pi_model $driver $half_cap [expr { $wire_res * $segment }] $half_cap
    foreach pin [get_pins -of_objects [get_nets vb_reset_wire_$index] -filter "direction == input"] {
      sta::set_elmore $driver $pin $wire_delay
    }
  }
  return $repeaters
}

# Worst setup path and failing count from the given start points, to the
# given end points if any
proc worst_setup { starts ends_at } {
  if { [llength $ends_at] > 0 } {
    set ends [find_timing_paths -from $starts -to $ends_at -path_delay max -corner WC \
      -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
  } else {
    set ends [find_timing_paths -from $starts -path_delay max -corner WC \
      -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
  }
  if { [llength $ends] == 0 } {
    error "no reset path at WC from [get_full_name [lindex $starts 0]]"
  }
  set failing [failing_count $ends]
  set worst [lindex $ends 0]
  return [format "WC max slack %.1f start %s end %s failing %d" [get_property $worst slack] \
    [get_full_name [get_property $worst startpoint]] \
    [get_full_name [get_property $worst endpoint]] $failing]
}

# Area under each unit instance
set unit_area [dict create]
foreach inst [$block getInsts] {
  set name [string map {\\ ""} [$inst getName]]
  if { [string match vb_reset_* $name] } {
    continue
  }
  set master [$inst getMaster]
  set cell_area [expr { double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [regexp {^((?:g_\w+\[\d+\]\.)*u_\w+)[./]} $name -> unit] } {
    if { ![dict exists $unit_area $unit] } {
      dict set unit_area $unit 0.0
    }
    dict set unit_area $unit [expr { [dict get $unit_area $unit] + $cell_area }]
  }
}

# The unit a register serves: the unit that most of the named cells near its
# loads lie under. The reset gates of a flattened unit have no name of their own, so we look up to
# three cells past them.
proc served_unit { inst } {
  global original_loads
  set counts [dict create]
  set level [dict get $original_loads [[output_net $inst] getName]]
  set seen [dict create]
  set hits 0
  for {set depth 0} {$depth < 4 && $hits < 64 && [llength $level] > 0} {incr depth} {
    set next {}
    foreach load $level {
      if { [dict exists $seen $load] } {
        continue
      }
      dict set seen $load 1
      set name [string map {\\ ""} [$load getName]]
      if { [regexp {^((?:g_\w+\[\d+\]\.)*u_\w+)[./]} $name -> unit] } {
        dict incr counts $unit
        incr hits
      } elseif { ![[$load getMaster] isSequential] } {
        foreach iterm [$load getITerms] {
          if { [$iterm isOutputSignal] && [$iterm getNet] ne "NULL" } {
            foreach sink [input_loads [$iterm getNet]] {
              lappend next [$sink getInst]
            }
          }
        }
      }
    }
    set level $next
  }
  set best ""
  set best_count 0
  dict for {unit count} $counts {
    if { $count > $best_count } {
      set best $unit
      set best_count $count
    }
  }
  return $best
}

# Every wire goes in before any path is timed, so that each path sees all of
# them
set unit_rows {}
if { $pipelined } {
  set served [dict create]
  set unit_registers {}
  foreach inst $unit_stages {
    if { [string match *glue* [$inst getName]] } {
      continue
    }
    set unit [served_unit $inst]
    if { $unit eq "" } {
      error "no unit behind [$inst getName]"
    }
    dict set served $inst $unit
    lappend unit_registers $inst
  }
  set core_span [expr { 1.5 * [wire_span $area] }]
  set unit_inputs {}
  set pending [input_loads [output_net [lindex $pin_stage 0]]]
  while { [llength $pending] > 0 } {
    set iterm [lindex $pending 0]
    set pending [lrange $pending 1 end]
    set inst [$iterm getInst]
    if { [lsearch -exact $unit_registers $inst] >= 0 } {
      lappend unit_inputs $iterm
    } elseif { [string match vb_reset_tree_* [$inst getName]] } {
      set pending [concat $pending [input_loads [output_net $inst]]]
    }
  }
  if { [llength $unit_inputs] != [llength $unit_registers] } {
    error "[llength $unit_inputs] of [llength $unit_registers] unit registers behind the pin stage"
  }
  set core_repeaters [insert_wire [output_net [lindex $pin_stage 0]] $unit_inputs $core_span]
  foreach inst $unit_registers {
    set unit [dict get $served $inst]
    set span [wire_span [dict get $unit_area $unit]]
    set net [output_net $inst]
    set repeaters [insert_wire $net [input_loads $net] $span]
    lappend unit_rows [list $unit [get_cells [$inst getName]] [dict get $unit_area $unit] \
      $span $repeaters]
  }
} else {
  set span [wire_span $area]
  set repeaters [insert_wire $reset_net [input_loads $reset_net] $span]
  lappend unit_rows [list $::env(DESIGN_NAME) [get_ports i_rst_n] $area $span $repeaters]
}

# Worst reset path of each kind with the wires: from the pin, across the core
# to the unit registers, and from each unit register through its unit
if { $pipelined } {
  puts $out "reset port [worst_setup [get_ports i_rst_n] {}]"
  set unit_cells {}
  foreach inst $unit_registers {
    lappend unit_cells [get_cells [$inst getName]]
  }
  puts $out [format "reset core %s span %.0f repeaters %d" \
    [worst_setup [lindex $reset_starts 1] $unit_cells] $core_span $core_repeaters]
}
foreach row $unit_rows {
  lassign $row unit start unit_cell_area span repeaters
  puts $out [format "reset unit %s %s area %.0f span %.0f repeaters %d" $unit \
    [worst_setup $start {}] $unit_cell_area $span $repeaters]
}
puts $out "end"
close $out

# Worst reset paths with the wires for reading
foreach row $unit_rows {
  report_checks -from [lindex $row 1] -path_delay max -corner WC -fields {fanout cap slew} \
    >> $paths_file
}
if { $pipelined } {
  report_checks -from [get_ports i_rst_n] -path_delay max -corner WC -fields {fanout cap slew} \
    >> $paths_file
  report_checks -from [lindex $reset_starts 1] -to $unit_cells -path_delay max -corner WC \
    -fields {fanout cap slew} >> $paths_file
}

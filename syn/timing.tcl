# Timing of the synthesized netlist before placement, run through the flow's
# `make run` so that both corners' Liberty files are loaded
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/vb_timing.rpt
set paths_file $::env(REPORTS_DIR)/vb_timing_paths.rpt
set out [open $report w]

# Data pins only. Every control register takes i_rst_n through one net that
# is buffered only at placement, so until then its slew and delay mean
# nothing. Reset paths are timed with the layout by make pnr.
set_false_path -from [get_ports i_rst_n]

# Worst paths per corner and check
foreach {corner check} {WC max BC min} {
  set ends [find_timing_paths -path_delay $check -corner $corner \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $ends] == 0 } {
    puts $out "$corner $check none"
    continue
  }
  set worst [lindex $ends 0]
  set slack [get_property $worst slack]
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  set failing [llength [find_timing_paths -path_delay $check -corner $corner \
    -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]]
  puts $out [format "%s %s slack %.1f start %s end %s failing %d" \
    $corner $check $slack $start $end $failing]
}

# Macros
set block [ord::get_db_block]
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

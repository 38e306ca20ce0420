# Hold repair buffer limit
# Every port path is timed against the built clock tree while its external
# launch is taken at the ideal clock, so hold repair at the ports needs more
# buffers than the resizer's default 20% of the cells. We raise the limit to
# let the repair finish and leave any slack it cannot fix to the sign-off check.
rename repair_timing vb_repair_timing
proc repair_timing { args } {
  vb_repair_timing -max_buffer_percent 100 {*}$args
}

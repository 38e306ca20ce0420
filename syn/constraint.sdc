# One 533 MHz clock; ASAP7 works in picoseconds
set clk_period 1876
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Port budget. We expect the SoC to launch and capture every port of the block
# in a register close to it (an AXI register slice or the APB bridge), so the
# fabric in between is routing and a few gates. It gets 40% of the period on
# either side, which leaves the block 60% for its own port logic. For hold, the
# fabric is taken to add at least 20 ps, less than one flop's clock-to-output
# at the fast corner (about 34 ps), so a port path is never timed against a
# zero delay.
set io_max [expr {$clk_period * 0.4}]
set io_min 20
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# One 533 MHz clock; ASAP7 works in picoseconds
set clk_period 1876
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Clock uncertainty. Before the clock tree is built it covers skew and jitter;
# the layout propagates the tree, so there it is jitter and margin.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 15 [get_clocks core_clock]

# Port budget. For the whole block we expect the SoC to launch and capture
# every port in a register close to it (an AXI register slice or the APB
# bridge), so the fabric in between is routing and a few gates. It gets 40%
# of the period on either side, which leaves the block 60% for its own port
# logic. A unit laid out alone faces another unit instead, which spends its
# own share of the same cycle, so unit ports split the period evenly. A path
# from a register in one unit to a register in the next then adds up to one
# period, and a path that runs from port to port through a unit is given
# nothing there. Such paths are timed only in the synthesis of the whole block.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
if { [string match vb_top* $::env(DESIGN_NAME)] } {
  set io_max [expr {$clk_period * 0.4}]
} else {
  set io_max [expr {$clk_period * 0.5}]
}

# For hold, the fabric is taken to add at least 20 ps, less than one flop's
# clock-to-output at the fast corner (about 34 ps), so a port path is never
# timed against a zero delay.
set io_min 20
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# Port drive and load. Inputs are driven by a small buffer and outputs carry
# the platform's own synthesis load, about four gate inputs and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# One 533 MHz clock; ASAP7 works in picoseconds
set clk_period 1876
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Ports: the SoC fabric takes 40% of the period on either side, and holds
# for at least 20 ps
set io_max [expr {$clk_period * 0.4}]
set io_min 20
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# One 533 MHz clock; ASAP7 works in picoseconds
set clk_period 1876
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Clock uncertainty. Before the clock tree is built it covers skew and jitter;
# the layout propagates the tree, so there it is jitter and margin.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 15 [get_clocks core_clock]

# Port budget of the whole block. We expect the SoC to launch and capture
# every port in a register close to it (an AXI register slice or the APB
# bridge), so the fabric in between is routing and a few gates. It gets 40%
# of the period on either side, which leaves the block 60% for its own port
# logic.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set design $::env(DESIGN_NAME)
set unit [expr { ![string match vb_top* $design] }]
if { $unit } {
  set io_max [expr {$clk_period * 0.5}]
} else {
  set io_max [expr {$clk_period * 0.4}]
}

# For hold, the fabric is taken to add at least 20 ps, less than one flop's
# clock-to-output at the fast corner (about 34 ps), so a port path is never
# timed against a zero delay.
set io_min 20
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# Unit ports. A unit laid out alone faces another unit, which spends its own
# share of the same cycle. Every signal between units has one settle time, a
# fraction of the period: the driving unit must have it settled by then
# (output delay of the rest of the period) and the receiving units take it
# from then (input delay of that fraction). A path from a register in one unit
# through any number of units to a register in another is then given exactly
# one period in all. Signals not listed settle at half the period, so a path
# from port to port through a unit on such a signal gets nothing and fails in
# that unit until its signals are listed here.
#
# Every unit takes its reset from a register of its own in vb_reset_pipe, so
# the reset settles after that register's clock-to-output (99.3 ps for a
# DFFHQx4 at the slow corner), and the tree and wire inside the unit are timed
# in the unit's own run. The unit ports wired straight to a block port
# (block_in) settle at the block's 40%. A port that passes a gate of vb_top on the way
# settles 3% later or earlier to leave that gate its time, and so do inputs
# that vb_top derives from other units' outputs (glue, run from stopped,
# taps_on from the tap caps). Early settle times go to signals that leave a
# register and enter deep logic (cfo feeds the NCO phase adder of vb_ingress,
# and the kernel and gain tables of vb_regs are indexed in vb_tapest in the
# same cycle, the position tables, flops in vb_regs as well, by the walkers
# of vb_pilot, and the tap index of vb_tapest_pilot_ls, a register output that
# selects one of the held taps of vb_tapest),
# late ones to chains without a register (vb_pilot forms the sign-table
# address from i_ext_data, and vb_fint gates o_grid_ready with the reset).
# The mode bit of the window descriptor (bit 18) leaves a register of vb_loops
# and passes vb_seq to o_fft_mode while no symbol is held, so it settles early
# as well. win_start runs from the sample valid of vb_ingress through vb_loops and
# vb_seq into the sample-buffer write of vb_fft. A transform-memory request
# runs from a client through the sequencer's AND-OR select, which takes each
# request's own valid bit (the top bit of a one-branch tm_req_t), into the
# address logic of vb_fft. Every client drives its request from registers
# through a few gates at most, which leaves the select about a fifth of the period.
# The valid bit of vb_eq leaves a register directly and settles earliest,
# because vb_dd writes only in the cycles that vb_eq leaves free and forms its
# own valid bit from it in one gate.
set settle {
  reset           0.06
  block_in        0.40
  block_in_glue   0.43
  block_out_glue  0.57
  glue            0.53
  dec_valid       0.60
  rd_valid        0.30
  sample_valid    0.15
  cfo             0.15
  backoff         0.25
  kernel          0.40
  positions       0.25
  ramp            0.25
  grid            0.35
  win_desc        0.30
  win_start       0.40
  fft_mode        0.40
  cap_start       0.65
  stopped         0.60
  run             0.63
  tap_cap         0.25
  cfg_tap_cap     0.25
  taps_on         0.28
  eq_tm_valid     0.14
  client_tm_req   0.25
  client_tm_valid 0.295
  fft_tm_req      0.51
  fft_tm_valid    0.80
  fft_tm_rsp      0.15
  client_tm_rsp   0.30
  sign_addr       0.75
  grid_ready      0.60
  grid_ready_glue 0.63
  tap_index       0.12
  win_mode        0.13
}

# Ports of each unit on those signals. An entry for one bit of a bus
# overrides the entry for the whole bus before it.
set unit_ports {
  vb_ingress {
    i_rst_n reset i_sample block_in i_valid block_in_glue o_valid sample_valid
    i_cfo cfo
  }
  vb_gisync {
    i_rst_n reset i_valid sample_valid
  }
  vb_loops {
    i_rst_n reset i_valid sample_valid o_cfo cfo o_win_start win_start
    o_win_desc win_desc o_win_desc[18] win_mode i_search_grid glue i_backoff backoff i_run run
    i_taps_on taps_on i_taps_next taps_on o_ramp ramp
  }
  vb_seq {
    i_rst_n reset i_win_start win_start i_win_desc win_desc
    i_win_desc[18] win_mode o_cap_start cap_start o_fft_mode fft_mode o_stopped stopped
    o_tap_cap tap_cap i_tap_cap cfg_tap_cap i_pilot_tm_req client_tm_req
    i_pilot_tm_req[157] client_tm_valid i_fint_tm_req client_tm_req
    i_fint_tm_req[157] client_tm_valid i_tapest_tm_req client_tm_req
    i_tapest_tm_req[157] client_tm_valid i_dd_tm_req client_tm_req
    i_dd_tm_req[157] client_tm_valid i_eq_tm_req client_tm_req
    i_eq_tm_req[157] eq_tm_valid o_fft_tm_req fft_tm_req
    o_fft_tm_req[157] fft_tm_valid i_fft_tm_rsp fft_tm_rsp
    o_pilot_tm_rsp client_tm_rsp o_tapest_tm_rsp client_tm_rsp
    o_dd_tm_rsp client_tm_rsp o_eq_tm_rsp client_tm_rsp
  }
  vb_fft {
    i_rst_n reset i_cap_valid sample_valid i_cap_start cap_start
    i_mode fft_mode i_tm_req fft_tm_req i_tm_req[157] fft_tm_valid
    o_tm_rsp fft_tm_rsp
  }
  vb_pilot {
    i_rst_n reset o_tm_req client_tm_req o_tm_req[157] client_tm_valid
    i_tm_rsp client_tm_rsp o_sign_addr sign_addr i_ramp ramp
    i_cp_table positions i_tps_table positions
  }
  vb_fint {
    i_rst_n reset o_tm_req client_tm_req o_tm_req[157] client_tm_valid
    i_grid_valid glue o_grid_ready grid_ready i_grid grid
  }
  vb_tapest {
    i_rst_n reset o_tm_req client_tm_req o_tm_req[157] client_tm_valid
    i_tm_rsp client_tm_rsp i_clear run i_tap_cap tap_cap i_start glue
    i_kernel kernel i_gain kernel i_tap_index tap_index
  }
  vb_dd {
    i_rst_n reset o_tm_req client_tm_req o_tm_req[157] client_tm_valid
    i_port_busy eq_tm_valid i_car_valid dec_valid o_sign_addr sign_addr
  }
  vb_eq {
    i_rst_n reset o_tm_req client_tm_req o_tm_req[157] eq_tm_valid
    i_tm_rsp client_tm_rsp i_rd_valid rd_valid o_dec_valid dec_valid
    i_m_tready block_in_glue o_m_tvalid block_out_glue o_m_tlast block_out_glue
  }
  vb_regs {
    i_rst_n reset i_stopped stopped i_tap_cap_active tap_cap i_cfo cfo
    o_cfg_tap_cap cfg_tap_cap i_sign_addr sign_addr i_psel block_in
    i_penable block_in_glue i_bus_open block_in_glue i_pwrite block_in i_paddr block_in i_pwdata block_in
    i_pstrb block_in i_pprot block_in o_pready block_out_glue i_evt_sat glue
    o_cfg_backoff backoff o_kernel kernel o_gain kernel
    o_cp_table positions o_tps_table positions
  }
  vb_tint {
    i_rst_n reset o_rd_valid rd_valid i_grid_ready grid_ready_glue o_grid grid
  }
  vb_tapest_pilot_ls {
    i_rst_n reset i_start glue i_grid_valid glue o_grid_ready grid_ready
    i_grid grid o_tap_index tap_index
  }
}
if { $unit } {
  foreach {port signal} [dict get $unit_ports $design] {
    set fraction [dict get $settle $signal]
    set ports [get_ports $port]
    if { [string match i_* $port] } {
      set delay [expr {$clk_period * $fraction}]
      set_input_delay -max $delay -clock core_clock $ports
    } else {
      set delay [expr {$clk_period * (1 - $fraction)}]
      set_output_delay -max $delay -clock core_clock $ports
    }
  }
}

# Port drive and load. Inputs are driven by a small buffer and outputs carry
# the platform's own synthesis load, about four gate inputs and a short wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

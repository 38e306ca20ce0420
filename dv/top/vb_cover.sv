// Cover points of the top-level test plan, bound into vb_top, vb_regs and vb_tapest

module vb_top_cover
  import vb_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic           [NUM_BRANCHES-1:0] i_s_axis_tvalid,
    input logic           [NUM_BRANCHES-1:0] o_s_axis_tready,
    input logic                              o_m_axis_tvalid,
    input logic                              i_m_axis_tready,
    input logic                              i_psel,
    input logic                              o_lock,
    input logic                              out_symbol,
    input sym_desc_t                         out_desc,
    input constellation_e                    cfg_constellation,
    input logic                              cfg_force_mode,
    input est_mode_e                         est_mode,
    input logic           [       TAP_W-1:0] tap_cap,
    input logic           [NUM_BRANCHES-1:0] dd_start,
    input logic                              drop,
    input logic                              slip,
    input logic                              lock_loss,
    input logic                              stopped,
    input logic           [NUM_BRANCHES-1:0] snap_req,
    input logic           [NUM_BRANCHES-1:0] snap_done,
    input logic           [NUM_BRANCHES-1:0] branch_ok,
    input logic                              tps_frame_valid,
    input logic           [     TPS_MAX-1:0] tps_bits,
    input logic           [     TPS_MAX-1:0] tps_mask
);
  // Counting starts at the first reset, because the state before it is random
  bit   reset_seen = 1'b0;
  logic counting;

  always @(posedge i_clk) if (!i_rst_n) reset_seen <= 1'b1;
  assign counting = reset_seen && i_rst_n;

  // TPS fields by symbol index
  localparam int TPS_CONSTELLATION = 25;
  localparam int TPS_RATE_HP = 30;

  logic       lost_r;
  logic       ran_r;
  logic [1:0] tps_constellation;
  logic [2:0] tps_rate;
  logic       tps_constellation_valid;
  logic       tps_rate_valid;

  // Lock lost since reset, and a stop seen since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
      ran_r  <= 1'b0;
    end else begin
      if (lock_loss) lost_r <= 1'b1;
      if ($rose(stopped)) ran_r <= 1'b1;
    end
  end

  assign tps_constellation = {tps_bits[TPS_CONSTELLATION], tps_bits[TPS_CONSTELLATION+1]};
  assign tps_rate = {tps_bits[TPS_RATE_HP], tps_bits[TPS_RATE_HP+1], tps_bits[TPS_RATE_HP+2]};
  assign tps_constellation_valid = tps_frame_valid && (&tps_mask[TPS_CONSTELLATION+:2]);
  assign tps_rate_valid = tps_frame_valid && (&tps_mask[TPS_RATE_HP+:3]);

  // Output symbols by mode and guard
  cover_out_2k :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && out_desc.mode == MODE_2K);
  cover_out_8k :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && out_desc.mode == MODE_8K);
  cover_out_guard_1_32 :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && out_desc.guard == GUARD_1_32);
  cover_out_guard_1_16 :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && out_desc.guard == GUARD_1_16);
  cover_out_guard_1_8 :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && out_desc.guard == GUARD_1_8);
  cover_out_guard_1_4 :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && out_desc.guard == GUARD_1_4);

  // Output symbols by build, estimation mode and constellation
  cover_out_one_branch :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && NUM_BRANCHES == 1);
  cover_out_two_branches :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && NUM_BRANCHES == 2);
  cover_out_two_branches_one_dead :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && NUM_BRANCHES == 2 && !(&branch_ok));
  cover_out_2d :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && est_mode == EST_2D);
  cover_out_1d :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && est_mode == EST_1D);
  cover_out_qpsk :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && cfg_constellation == CONST_QPSK);
  cover_out_16qam :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && cfg_constellation == CONST_16QAM);
  cover_out_64qam :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && cfg_constellation == CONST_64QAM);

  // Tap search and decision-directed pass
  cover_out_search_off :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && tap_cap == '0);
  cover_out_search_on :
  cover property (@(posedge i_clk) disable iff (!counting) out_symbol && tap_cap != '0);
  cover_dd_pass :
  cover property (@(posedge i_clk) disable iff (!counting) |dd_start);
  cover_est_mode_change_locked :
  cover property (@(posedge i_clk) disable iff (!counting) o_lock && $changed(est_mode));

  // Acquisition and lock
  cover_lock_detected :
  cover property (@(posedge i_clk) disable iff (!counting) $rose(o_lock) && !cfg_force_mode);
  cover_lock_forced :
  cover property (@(posedge i_clk) disable iff (!counting) $rose(o_lock) && cfg_force_mode);
  cover_lock_loss :
  cover property (@(posedge i_clk) disable iff (!counting) lock_loss);
  cover_relock_after_loss :
  cover property (@(posedge i_clk) disable iff (!counting) lost_r && $rose(o_lock));
  cover_drop :
  cover property (@(posedge i_clk) disable iff (!counting) drop);
  cover_slip :
  cover property (@(posedge i_clk) disable iff (!counting) slip);

  // TPS frames, by the constellation and high-priority rate they carry
  cover_tps_frame :
  cover property (@(posedge i_clk) disable iff (!counting) tps_frame_valid);
  cover_tps_qpsk :
  cover property (@(posedge i_clk) disable iff (!counting) tps_constellation_valid && tps_constellation == 2'd0);
  cover_tps_16qam :
  cover property (@(posedge i_clk) disable iff (!counting) tps_constellation_valid && tps_constellation == 2'd1);
  cover_tps_64qam :
  cover property (@(posedge i_clk) disable iff (!counting) tps_constellation_valid && tps_constellation == 2'd2);
  cover_tps_rate_1_2 :
  cover property (@(posedge i_clk) disable iff (!counting) tps_rate_valid && tps_rate == 3'd0);
  cover_tps_rate_2_3 :
  cover property (@(posedge i_clk) disable iff (!counting) tps_rate_valid && tps_rate == 3'd1);
  cover_tps_rate_3_4 :
  cover property (@(posedge i_clk) disable iff (!counting) tps_rate_valid && tps_rate == 3'd2);
  cover_tps_rate_5_6 :
  cover property (@(posedge i_clk) disable iff (!counting) tps_rate_valid && tps_rate == 3'd3);
  cover_tps_rate_7_8 :
  cover property (@(posedge i_clk) disable iff (!counting) tps_rate_valid && tps_rate == 3'd4);

  // Stop, restart and reset
  cover_stop_after_run :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && $past(
      i_rst_n
  ) && $rose(
      stopped
  ));
  cover_enable_after_stop :
  cover property (@(posedge i_clk) disable iff (!counting) ran_r && $fell(stopped));
  cover_reset_output_traffic :
  cover property (@(posedge i_clk) disable iff (!reset_seen) i_rst_n && o_m_axis_tvalid ##1 !i_rst_n);
  cover_reset_input_traffic :
  cover property (@(posedge i_clk) disable iff (!reset_seen) i_rst_n && (|i_s_axis_tvalid) ##1 !i_rst_n);
  cover_apb_first_cycle_after_reset :
  cover property (@(posedge i_clk) disable iff (!reset_seen) !i_rst_n ##1 i_rst_n && i_psel);

  // Stream handshakes
  cover_output_stall :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && o_m_axis_tvalid && !i_m_axis_tready);
  cover_input_held :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && i_s_axis_tvalid[0] && !o_s_axis_tready[0]);

  // Snapshot
  cover_snapshot_request :
  cover property (@(posedge i_clk) disable iff (!counting) |snap_req);
  cover_snapshot_done :
  cover property (@(posedge i_clk) disable iff (!counting) |snap_done);
endmodule

module vb_regs_cover
  import vb_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             first,
    input logic             i_pwrite,
    input logic             table_hit,
    input logic             snap_hit,
    input logic             access_ok,
    input logic             i_stopped,
    input logic [IRQ_W-1:0] irq_status_r,
    input logic [IRQ_W-1:0] irq_enable_r,
    input logic             o_irq
);
  // Counting starts at the first reset, because the state before it is random
  bit   reset_seen = 1'b0;
  logic counting;

  always @(posedge i_clk) if (!i_rst_n) reset_seen <= 1'b1;
  assign counting = reset_seen && i_rst_n;

  // Refused accesses
  cover_table_write_refused_running :
  cover property (@(posedge i_clk) disable iff (!counting) first && i_pwrite && table_hit && !i_stopped && !access_ok);
  cover_table_write_stopped :
  cover property (@(posedge i_clk) disable iff (!counting) first && i_pwrite && table_hit && i_stopped && access_ok);
  cover_snapshot_write_refused :
  cover property (@(posedge i_clk) disable iff (!counting) first && i_pwrite && snap_hit && !access_ok);

  // Interrupt output raised by each source
  cover_irq_lock_loss :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && !o_irq ##1
      o_irq && irq_status_r[IRQ_LOCK_LOSS] && irq_enable_r[IRQ_LOCK_LOSS]);
  cover_irq_sym_drop :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && !o_irq ##1
      o_irq && irq_status_r[IRQ_SYM_DROP] && irq_enable_r[IRQ_SYM_DROP]);
  cover_irq_tps_ready :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && !o_irq ##1
      o_irq && irq_status_r[IRQ_TPS_READY] && irq_enable_r[IRQ_TPS_READY]);
endmodule

module vb_tapest_cover
  import vb_tapest_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  iter_valid_r,
    input logic  iter_commit_r,
    input logic  search_done_r,
    input logic  search_empty,
    input stop_e stop_r
);
  // Counting starts at the first reset, because the state before it is random
  bit   reset_seen = 1'b0;
  logic counting;

  always @(posedge i_clk) if (!i_rst_n) reset_seen <= 1'b1;
  assign counting = reset_seen && i_rst_n;

  // Search outcomes
  cover_tap_rejected :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && iter_valid_r && !iter_commit_r);
  cover_search_stop_tap_cap :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && search_done_r && stop_r == STOP_TAPS);
  cover_search_stop_iteration_cap :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && search_done_r && stop_r == STOP_ITERS);
  cover_search_stop_lse :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && search_done_r && stop_r == STOP_LSE);
  cover_search_commits_nothing :
  cover property (@(posedge i_clk) disable iff (!counting) i_rst_n && search_done_r && search_empty);
endmodule

bind vb_top vb_top_cover #(
    .NUM_BRANCHES(NUM_BRANCHES)
) u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s_axis_tvalid(i_s_axis_tvalid),
    .o_s_axis_tready(o_s_axis_tready),
    .o_m_axis_tvalid(o_m_axis_tvalid),
    .i_m_axis_tready(i_m_axis_tready),
    .i_psel(i_psel),
    .o_lock(o_lock),
    .out_symbol(out_symbol),
    .out_desc(out_desc),
    .cfg_constellation(cfg_constellation),
    .cfg_force_mode(cfg_force_mode),
    .est_mode(est_mode),
    .tap_cap(tap_cap),
    .dd_start(dd_start),
    .drop(drop),
    .slip(slip),
    .lock_loss(lock_loss),
    .stopped(stopped),
    .snap_req(snap_req),
    .snap_done(snap_done),
    .branch_ok(branch_ok),
    .tps_frame_valid(tps_frame_valid),
    .tps_bits(tps_bits),
    .tps_mask(tps_mask)
);

bind vb_regs vb_regs_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .first(first),
    .i_pwrite(i_pwrite),
    .table_hit(table_hit),
    .snap_hit(snap_hit),
    .access_ok(access_ok),
    .i_stopped(i_stopped),
    .irq_status_r(irq_status_r),
    .irq_enable_r(irq_enable_r),
    .o_irq(o_irq)
);

bind vb_tapest vb_tapest_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .iter_valid_r(iter_valid_r),
    .iter_commit_r(iter_commit_r),
    .search_done_r(search_done_r),
    .search_empty(search_taps_r == '0),
    .stop_r(stop_r)
);

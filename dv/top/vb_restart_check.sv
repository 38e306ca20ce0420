// Restart against cold start: control state of every unit at each restart and start

package vb_restart_pkg;
  class restart_check;
    static bit on = 1'b0;
    static int starts = 0;
    static int restarts = 0;
    static int compared[string];
    static int differences = 0;
    static longint held[string];
    static int exercised[string];

    // One comparison with the state of a cold start
    static function void expect_value(string unit, string field, longint seen, longint expected,
                                      longint cycle);
      if (!on) return;
      compared[unit]++;
      if (seen != expected) begin
        differences++;
        $display("restart check: %s %s reads %0d at cycle %0d, %0d expected", unit, field, seen,
                 cycle, expected);
      end
    endfunction

    // A cleared field is held at the clear and compared after it. A field
    // whose stale value already equals its cold value cannot show a missed
    // clear, so only a stale value that differs counts as exercising it.
    static function void field(string unit, string name, longint seen, longint expected,
                               longint cycle, bit hold);
      string key = {unit, " ", name};
      if (!on) return;
      if (hold) begin
        held[key] = seen;
        return;
      end
      if (held.exists(key)) begin
        if (!exercised.exists(key)) exercised[key] = 0;
        if (held[key] != expected) exercised[key]++;
        held.delete(key);
      end
      expect_value(unit, name, seen, expected, cycle);
    endfunction

    // Ends the cycle in which every unit compared its state
    static function void close(string unit, longint cycle);
      if (on && differences != 0)
        $fatal(1, "restart check: %s differs from a cold start at cycle %0d in %0d fields", unit,
               cycle, differences);
    endfunction

    static function void finish(int restarts_min);
      string units = "";
      string idle = "";
      int count = 0;
      foreach (compared[unit]) units = {units, $sformatf(" %s %0d", unit, compared[unit])};
      $display("restart check: %0d starts, %0d restarts, fields compared:%s", starts, restarts,
               units);
      foreach (exercised[key]) begin
        if (exercised[key] != 0) count++;
        else idle = {idle, (idle == "") ? "" : ", ", key};
      end
      $display("restart check: %0d of %0d cleared fields held a stale value other than the cold one at least once",
               count, exercised.num());
      if (idle != "")
        $display("restart check: stale value equal to the cold value at every clear, so a missed clear would not show: %s",
                 idle);
      if (starts == 0) $fatal(1, "restart check: no start was compared");
      if (restarts < restarts_min)
        $fatal(1, "restart check: %0d restarts compared, at least %0d expected", restarts,
               restarts_min);
    endfunction
  endclass
endpackage

// One cleared field of a probe, held with hold set and compared otherwise
`define VB_RESTART_FIELD(NAME, SEEN, EXPECTED) \
  restart_check::field(UNIT, NAME, longint'(SEEN), longint'(EXPECTED), cycle, hold)

// Loops: acquisition, lock and numbering at the restart pulse, then the loop
// filters, window, placement, TPS and lock floor in the cycle after it
module vb_loops_restart_probe
  import vb_pkg::*;
  import vb_loops_pkg::*;
  import vb_restart_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_restart,
    input logic                                             i_flush,
    input acq_state_e                                       i_acq,
    input logic                                             i_lock,
    input logic                                             i_mode_valid,
    input logic                                             i_have_last,
    input logic                                             i_have_raw,
    input logic                                             i_win_start,
    input logic       [       TAG_W-1:0]                    i_wseq,
    input logic       [       TAG_W-1:0]                    i_tag_adj,
    input logic       [             1:0]                    i_phase_off,
    input logic       [     EPOCH_W-1:0]                    i_epoch,
    input logic       [            63:0]                    i_cfo_integ,
    input logic       [            63:0]                    i_cfo_value,
    input logic       [            63:0]                    i_sfo_integ,
    input logic       [            63:0]                    i_sfo_value,
    input logic       [             4:0]                    i_cfo_stage,
    input logic       [             4:0]                    i_sfo_stage,
    input logic       [             4:0]                    i_sfo_gear,
    input logic       [            30:0]                    i_sfo_left,
    input logic                                             i_win_armed,
    input logic                                             i_tap_mode,
    input logic       [FFT_LOG2_MAX-1:0]                    i_win_offset,
    input logic                                             i_list_valid,
    input logic                                             i_centre_valid,
    input logic                                             i_alias_armed,
    input logic       [             3:0]                    i_ramp_valid,
    input logic       [FFT_LOG2_MAX-1:0]                    i_history     [4],
    input logic       [NUM_BRANCHES-1:0]                    i_search_pend,
    input logic       [       TAP_W-1:0]                    i_tap_count   [NUM_BRANCHES],
    input logic                                             i_frame_sync,
    input logic       [            15:0]                    i_tps_valid,
    input logic       [    TPS_BITS-1:0]                    i_tps_mask,
    input logic       [NUM_BRANCHES-1:0][METRIC_W-1:0]      i_power_avg,
    input logic                                             i_meas_ack,
    input logic                                             i_meas_keep,
    input sym_desc_t                                        i_meas_desc,
    input logic       [      RAMP_W-1:0]                    i_ramp,
    input logic       [            15:0]                    i_cpe
);
  localparam string UNIT = "vb_loops";

  bit due = 1'b0;
  bit arming = 1'b0;
  bit first_keep = 1'b0;
  bit before_list = 1'b0;
  bit centre_early = 1'b0;
  acq_state_e acq_before = ACQ_COLD;
  logic [TAG_W-1:0] wseq_before;
  logic [TAG_W-1:0] tag_adj_before;
  logic [1:0] phase_off_before;
  logic [EPOCH_W-1:0] epoch_before;
  logic win_start_before;
  logic lock_before = 1'b0;
  logic mode_valid_before = 1'b0;
  logic have_last_before = 1'b0;
  logic have_raw_before = 1'b0;
  logic [EPOCH_W-1:0] epoch_restart;

  // Acquisition and lock, cleared with the pulse itself and held from the cycle before it
  function automatic void pulse(bit hold, longint cycle);
    `VB_RESTART_FIELD("acquisition state", hold ? acq_before : i_acq, ACQ_DETECT);
    `VB_RESTART_FIELD("lock", hold ? lock_before : i_lock, 0);
    `VB_RESTART_FIELD("mode valid", hold ? mode_valid_before : i_mode_valid, 0);
    `VB_RESTART_FIELD("last kept tag valid", hold ? have_last_before : i_have_last, 0);
    `VB_RESTART_FIELD("last raw tag valid", hold ? have_raw_before : i_have_raw, 0);
  endfunction

  // Loop filters, window, placement, TPS and lock floor
  function automatic void cleared(bit hold, longint cycle);
    `VB_RESTART_FIELD("CFO integrator", i_cfo_integ, 0);
    `VB_RESTART_FIELD("CFO output", i_cfo_value, 0);
    `VB_RESTART_FIELD("CFO update stages", i_cfo_stage, 0);
    `VB_RESTART_FIELD("SFO integrator", i_sfo_integ, 0);
    `VB_RESTART_FIELD("SFO output", i_sfo_value, 0);
    `VB_RESTART_FIELD("SFO update stages", i_sfo_stage, 0);
    `VB_RESTART_FIELD("SFO gear", i_sfo_gear, 0);
    `VB_RESTART_FIELD("SFO gear count", i_sfo_left, 0);
    `VB_RESTART_FIELD("window armed", i_win_armed, 0);
    `VB_RESTART_FIELD("window tap mode", i_tap_mode, 0);
    `VB_RESTART_FIELD("tap list valid", i_list_valid, 0);
    `VB_RESTART_FIELD("centre valid", i_centre_valid, 0);
    `VB_RESTART_FIELD("alias armed", i_alias_armed, 0);
    `VB_RESTART_FIELD("ramp history valid", i_ramp_valid, 0);
    foreach (i_history[i]) `VB_RESTART_FIELD($sformatf("kept offset %0d", i), i_history[i], 0);
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      `VB_RESTART_FIELD($sformatf("search pending %0d", b), i_search_pend[b], 0);
      `VB_RESTART_FIELD($sformatf("tap count %0d", b), i_tap_count[b], 0);
      `VB_RESTART_FIELD($sformatf("lock floor power %0d", b), i_power_avg[b], 0);
    end
    `VB_RESTART_FIELD("frame sync", i_frame_sync, 0);
    `VB_RESTART_FIELD("TPS valid flags", i_tps_valid, 0);
    `VB_RESTART_FIELD("TPS frame mask", i_tps_mask != '0, 0);
  endfunction

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      due = 1'b0;
      arming = 1'b0;
      first_keep = 1'b0;
      before_list = 1'b0;
      acq_before = ACQ_COLD;
    end else begin
      // No centre until a list of the new acquisition
      if (before_list && (i_list_valid || i_restart)) begin
        restart_check::field(UNIT, "centre valid before the first list", longint'(centre_early),
                             0, cycle, 1'b0);
        restart_check::close(UNIT, cycle);
        before_list = 1'b0;
      end
      if (before_list && i_centre_valid) centre_early = 1'b1;

      // Sub-units clear in the cycle after the pulse
      if (due) begin
        cleared(1'b0, cycle);
        restart_check::close(UNIT, cycle);
        due = 1'b0;
        before_list = 1'b1;
        centre_early = 1'b0;
      end

      // Acquisition and lock with the pulse; numbering carries on
      if (i_restart) begin
        pulse(1'b1, cycle);
        pulse(1'b0, cycle);
        if (acq_before == ACQ_COLD) begin
          restart_check::starts += restart_check::on;
        end else begin
          restart_check::restarts += restart_check::on;
          restart_check::expect_value(UNIT, "flush", longint'(i_flush), 1, cycle);
          restart_check::expect_value(UNIT, "window count", longint'(i_wseq),
                                      longint'(TAG_W'(wseq_before + TAG_W'(win_start_before))),
                                      cycle);
          restart_check::expect_value(UNIT, "tag adjust", longint'(i_tag_adj),
                                      longint'(tag_adj_before), cycle);
          restart_check::expect_value(UNIT, "pilot phase offset", longint'(i_phase_off),
                                      longint'(phase_off_before), cycle);
          restart_check::expect_value(UNIT, "epoch", longint'(i_epoch),
                                      longint'(EPOCH_W'(epoch_before + 1'b1)), cycle);
          epoch_restart = i_epoch;
          first_keep = 1'b1;
        end
        restart_check::close(UNIT, cycle);
        cleared(1'b1, cycle);
        restart_check::field(UNIT, "window offset at arming", longint'(i_win_offset), 0, cycle,
                             1'b1);
        restart_check::field(UNIT, "centre valid before the first list", longint'(i_centre_valid),
                             0, cycle, 1'b1);
        due = 1'b1;
        arming = 1'b1;
      end

      // Offset 0 at the first arming, and a gap with ramp and phase 0 at the first kept symbol
      if (arming && i_win_armed && !i_restart && !due) begin
        restart_check::field(UNIT, "window offset at arming", longint'(i_win_offset), 0, cycle,
                             1'b0);
        restart_check::close(UNIT, cycle);
        arming = 1'b0;
      end
      if (first_keep && i_meas_ack && i_meas_keep) begin
        restart_check::expect_value(UNIT, "epoch of the first kept symbol",
                                    longint'(i_meas_desc.epoch),
                                    longint'(EPOCH_W'(epoch_restart + 1'b1)), cycle);
        restart_check::expect_value(UNIT, "ramp of the first kept symbol", longint'(i_ramp), 0,
                                    cycle);
        restart_check::expect_value(UNIT, "phase of the first kept symbol", longint'(i_cpe), 0,
                                    cycle);
        restart_check::close(UNIT, cycle);
        first_keep = 1'b0;
      end

      acq_before = i_acq;
      wseq_before = i_wseq;
      tag_adj_before = i_tag_adj;
      phase_off_before = i_phase_off;
      epoch_before = i_epoch;
      win_start_before = i_win_start;
      lock_before = i_lock;
      mode_valid_before = i_mode_valid;
      have_last_before = i_have_last;
      have_raw_before = i_have_raw;
    end
  end
endmodule

// Front end: detection, schedule and fill counts in the cycle after the restart
module vb_gisync_restart_probe
  import vb_restart_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,
    input logic i_det_valid,
    input logic i_searching,
    input logic i_line_full,
    input logic i_first_group,
    input logic i_group_count_zero,
    input logic i_frac_cfo_zero
);
  localparam string UNIT = "vb_gisync";
  bit due = 1'b0;

  function automatic void cleared(bit hold, longint cycle);
    `VB_RESTART_FIELD("detection valid", i_det_valid, 0);
    `VB_RESTART_FIELD("searching", i_searching, 1);
    `VB_RESTART_FIELD("delay line full", i_line_full, 0);
    `VB_RESTART_FIELD("first group", i_first_group, 1);
    `VB_RESTART_FIELD("group count zero", i_group_count_zero, 1);
    `VB_RESTART_FIELD("fractional CFO zero", i_frac_cfo_zero, 1);
  endfunction

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      due = 1'b0;
    end else begin
      if (due && !i_restart) begin
        cleared(1'b0, cycle);
        restart_check::close(UNIT, cycle);
      end
      if (i_restart) cleared(1'b1, cycle);
      due = i_restart;
    end
  end
endmodule

// Guard correlator of one lag: no sample pass and an empty fill count after the restart
module vb_gicorr_restart_probe
  import vb_restart_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_restart,
    input logic i_pass_active,
    input logic i_fill_zero
);
  localparam string UNIT = "vb_gicorr";
  bit due = 1'b0;

  function automatic void cleared(bit hold, longint cycle);
    `VB_RESTART_FIELD("sample pass active", i_pass_active, 0);
    `VB_RESTART_FIELD("fill count zero", i_fill_zero, 1);
  endfunction

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      due = 1'b0;
    end else begin
      if (due) begin
        cleared(1'b0, cycle);
        restart_check::close(UNIT, cycle);
      end
      if (i_restart) cleared(1'b1, cycle);
      due = i_restart;
    end
  end
endmodule

// Sequencer: job list, halves and data delay in the cycle after a discard
module vb_seq_restart_probe
  import vb_restart_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_discard,
    input logic       i_idle,
    input logic       i_issue,
    input logic       i_flush_pend,
    input logic [1:0] i_delay_count,
    input logic [1:0] i_owned,
    input logic [1:0] i_ready,
    input logic       i_capturing,
    input logic [1:0] i_queue_count,
    input logic [5:0] i_epoch_link,
    input logic       i_stored_any
);
  localparam string UNIT = "vb_seq";
  bit due = 1'b0;

  function automatic void cleared(bit hold, longint cycle);
    `VB_RESTART_FIELD("step idle", i_idle, 1);
    `VB_RESTART_FIELD("step issued", i_issue, 0);
    `VB_RESTART_FIELD("flush pending", i_flush_pend, 0);
    `VB_RESTART_FIELD("data delay count", i_delay_count, 0);
    `VB_RESTART_FIELD("halves owned", i_owned, 0);
    `VB_RESTART_FIELD("halves captured", i_ready, 0);
    `VB_RESTART_FIELD("capturing", i_capturing, 0);
    `VB_RESTART_FIELD("capture queue", i_queue_count, 0);
    `VB_RESTART_FIELD("epoch links", i_epoch_link, 0);
    `VB_RESTART_FIELD("symbol stored", i_stored_any, 0);
  endfunction

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      due = 1'b0;
    end else begin
      if (due) begin
        cleared(1'b0, cycle);
        restart_check::close(UNIT, cycle);
      end
      if (i_discard) cleared(1'b1, cycle);
      due = i_discard;
    end
  end
endmodule

// Data delay: the descriptor taken for the output pass is the oldest one
// written since the last clear, so no slot of the previous acquisition is read
module vb_seq_delay_restart_probe
  import vb_pkg::*;
  import vb_seq_pkg::*;
  import vb_restart_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_clear,
    input logic      i_push,
    input sym_desc_t i_push_desc,
    input logic      i_pop,
    input logic      i_select,
    input sym_desc_t i_head_desc
);
  localparam string UNIT = "vb_seq data delay";
  sym_desc_t written[$];

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      written.delete();
    end else begin
      if (i_select) begin
        restart_check::expect_value(UNIT, "symbols written since the clear",
                                    longint'(written.size()), longint'(DELAY_SLOTS), cycle);
        if (written.size() != 0) begin
          restart_check::expect_value(UNIT, "tag of the selected descriptor",
                                      longint'(i_head_desc.tag), longint'(written[0].tag), cycle);
          restart_check::expect_value(UNIT, "epoch of the selected descriptor",
                                      longint'(i_head_desc.epoch), longint'(written[0].epoch),
                                      cycle);
          restart_check::expect_value(UNIT, "selected descriptor as written",
                                      longint'(i_head_desc != written[0]), 0, cycle);
        end
        restart_check::close(UNIT, cycle);
      end
      if (i_pop && written.size() != 0) void'(written.pop_front());
      if (i_push) written.push_back(i_push_desc);
      if (i_clear) written.delete();
    end
  end
endmodule

// Tap estimator: the held list is empty once the job running at the clear has ended
module vb_tapest_restart_probe
  import vb_pkg::*;
  import vb_restart_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_clear,
    input logic             i_idle,
    input logic [TAP_W-1:0] i_tap_count,
    input logic             i_clear_pend
);
  localparam string UNIT = "vb_tapest";
  bit clear_before = 1'b0;
  bit pending = 1'b0;
  bit due = 1'b0;

  // A clear held high (tap cap 0) is judged once, at its start
  always @(posedge i_clk) begin
    longint cycle;
    bit clear_start;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      clear_before = 1'b0;
      pending = 1'b0;
      due = 1'b0;
    end else begin
      if (due) begin
        restart_check::field(UNIT, "held taps", longint'(i_tap_count), 0, cycle, 1'b0);
        restart_check::field(UNIT, "clear pending", longint'(i_clear_pend), 0, cycle, 1'b0);
        restart_check::close(UNIT, cycle);
      end
      clear_start = i_clear && !clear_before;
      if (clear_start) restart_check::field(UNIT, "held taps", longint'(i_tap_count), 0, cycle, 1'b1);
      due = (pending || clear_start) && i_idle;
      pending = (pending || clear_start) && !i_idle;
      clear_before = i_clear;
    end
  end
endmodule

// Equalizer: the first job after a restart starts without a noise average
module vb_eq_restart_probe
  import vb_restart_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_noise_clear,
    input logic i_start,
    input logic i_noise_valid
);
  localparam string UNIT = "vb_eq";
  bit pending = 1'b0;

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      pending = 1'b0;
    end else begin
      if (pending && i_start) begin
        restart_check::field(UNIT, "noise average valid", longint'(i_noise_valid), 0, cycle, 1'b0);
        restart_check::close(UNIT, cycle);
        pending = 1'b0;
      end
      if (i_noise_clear) begin
        restart_check::field(UNIT, "noise average valid", longint'(i_noise_valid), 0, cycle, 1'b1);
        pending = 1'b1;
      end
    end
  end
endmodule

module vb_restart_binds;
  bind vb_loops vb_loops_restart_probe #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_restart_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(restart_r),
      .i_flush(flush_r),
      .i_acq(acq_r),
      .i_lock(lock_r),
      .i_mode_valid(mode_valid_r),
      .i_have_last(have_last_r),
      .i_have_raw(have_raw_r),
      .i_win_start(win_start),
      .i_wseq(wseq_r),
      .i_tag_adj(tag_adj_r),
      .i_phase_off(phase_off_r),
      .i_epoch(epoch_r),
      .i_cfo_integ(64'(u_cfo_loop.integ_r)),
      .i_cfo_value(64'(u_cfo_loop.value_r)),
      .i_sfo_integ(64'(u_sfo_loop.integ_r)),
      .i_sfo_value(64'(u_sfo_loop.value_r)),
      .i_cfo_stage(u_cfo_loop.stage_r),
      .i_sfo_stage(u_sfo_loop.stage_r),
      .i_sfo_gear(sfo_gear_r),
      .i_sfo_left(sfo_left_r),
      .i_win_armed(win_armed),
      .i_tap_mode(u_window.tap_mode_r),
      .i_win_offset(win_offset),
      .i_list_valid(u_place.list_valid_r),
      .i_centre_valid(u_place.centre_valid_r),
      .i_alias_armed(u_place.armed_r),
      .i_ramp_valid(u_place.ramp_valid_r),
      .i_history(u_place.history_r),
      .i_search_pend(u_place.pend_r),
      .i_tap_count(u_place.count_r),
      .i_frame_sync(u_tps.sync_r),
      .i_tps_valid(u_tps.recent_valid_r),
      .i_tps_mask(u_tps.mask_r),
      .i_power_avg(u_meas.power_avg_r),
      .i_meas_ack(meas_ack_r),
      .i_meas_keep(meas_keep_r),
      .i_meas_desc(meas_desc_r),
      .i_ramp(ramp_acc_r),
      .i_cpe(cpe_acc_r)
  );

  bind vb_gisync vb_gisync_restart_probe u_restart_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .i_det_valid(o_det_valid),
      .i_searching(state_r == ST_SEARCH),
      .i_line_full(line_fill_r[LINE_LOG2]),
      .i_first_group(first_group_r),
      .i_group_count_zero(group_count_r == '0),
      .i_frac_cfo_zero(o_frac_cfo == '0)
  );

  bind vb_gicorr vb_gicorr_restart_probe u_restart_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .i_pass_active(pass_active_r),
      .i_fill_zero(fill_r == '0)
  );

  bind vb_seq vb_seq_restart_probe u_restart_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_discard(discard_now),
      .i_idle(step_r == STEP_IDLE),
      .i_issue(issue_r),
      .i_flush_pend(flush_pend_r),
      .i_delay_count(u_delay.count_r),
      .i_owned(u_halves.owned_r),
      .i_ready(u_halves.ready_r),
      .i_capturing(u_halves.capturing_r),
      .i_queue_count(u_halves.queue_count_r),
      .i_epoch_link(epoch_link_r),
      .i_stored_any(stored_any_r)
  );

  bind vb_seq_delay vb_seq_delay_restart_probe u_restart_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_push(i_push),
      .i_push_desc(i_push_desc),
      .i_pop(i_pop),
      .i_select(i_select),
      .i_head_desc(o_head_desc)
  );

  bind vb_tapest vb_tapest_restart_probe u_restart_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_clear),
      .i_idle(state_r == STATE_IDLE),
      .i_tap_count(tap_count_r),
      .i_clear_pend(clear_pend_r)
  );

  bind vb_eq vb_eq_restart_probe u_restart_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_noise_clear(i_noise_clear),
      .i_start(i_start),
      .i_noise_valid(u_stats.noise_valid_r)
  );
endmodule

// Top-level tests, chosen by name
package vb_top_test_pkg;
  import vb_pkg::*;
  import vb_env_pkg::*;
  import vb_tb_pkg::*;

  `include "vb_test.sv"
  `include "regs_reset.sv"
  `include "regs_tables.sv"
  `include "regs_reset_traffic.sv"
  `include "regs_reset_write.sv"
  `include "stop_no_signal.sv"
  `include "input_pacing.sv"
  `include "vb_truth_board.sv"
  `include "vb_datapath_test.sv"
  `include "datapath_tests.sv"
  `include "irq.sv"
  `include "mainpath_tests.sv"
  `include "phase_echo.sv"
  `include "tap_echo.sv"
  `include "place_tests.sv"
  `include "alias_tests.sv"
  `include "dd_tests.sv"
  `include "status_tests.sv"
  `include "restart_fade.sv"
  `include "one_dim_tests.sv"
  `include "float_tests.sv"
  `include "diversity_fade.sv"
  `include "snapshot.sv"
  `include "counters.sv"
  `include "no_pilots.sv"
  `include "lock_level.sv"
  `include "mode_change.sv"
  `include "lock_reset.sv"
  `include "tap_rules.sv"
  `include "occupancy_frame.sv"
  `include "highway_tests.sv"
  `include "highway_echo.sv"
  `include "alias_after_lock.sv"
  `include "cover_tests.sv"
  `include "restart_tests.sv"
  `include "level_tests.sv"
  `include "noise_tests.sv"
  `include "fallback_tests.sv"
  `include "early_step.sv"
  `include "centre_tests.sv"
  `include "tap_drop.sv"
  `include "far_echo_drop.sv"
  `include "reset_ports.sv"

  function automatic vb_test create_event_test(string name, vb_env env);
    fade_test fade;
    branch_step_test branch_step;
    snapshot_test snapshot;
    counters_test counters;
    no_pilots_test no_pilots;
    mode_loss_change_test mode_change;
    lock_low_snr_test low_snr;
    lock_level_sweep_test level_sweep;
    lock_fade_frame_test fade_frame;
    no_pilots_levels_test no_pilots_levels;
    case (name)
      "mrc_fade_2k_g8": begin
        fade = new(env);
        return fade;
      end
      "branch_step_2k": begin
        branch_step = new(env);
        return branch_step;
      end
      "snapshot": begin
        snapshot = new(env);
        return snapshot;
      end
      "counters": begin
        counters = new(env);
        return counters;
      end
      "no_pilots": begin
        no_pilots = new(env);
        return no_pilots;
      end
      "no_pilots_reset": begin
        no_pilots = new(env);
        no_pilots.thresh_reset = 1'b1;
        return no_pilots;
      end
      "lock_snr10": begin
        low_snr = new(env);
        return low_snr;
      end
      "lock_level_sweep_2k": begin
        level_sweep = new(env);
        return level_sweep;
      end
      "lock_fade_frame_2k": begin
        fade_frame = new(env);
        return fade_frame;
      end
      "no_pilots_levels_2k": begin
        no_pilots_levels = new(env);
        return no_pilots_levels;
      end
      "mode_change": begin
        mode_change = new(env);
        return mode_change;
      end
      default: return null;
    endcase
  endfunction

  function automatic vb_test create_test(string name, vb_env env);
    regs_reset_test regs_reset;
    regs_tables_test regs_tables;
    regs_reset_traffic_test regs_reset_traffic;
    regs_reset_write_test regs_reset_write;
    reset_ports_test reset_ports;
    stop_no_signal_test stop_no_signal;
    input_pacing_test input_pacing;
    irq_test irq;
    acq_test acq;
    backpressure_drop_test backpressure_drop;
    epoch_drop_test epoch_drop;
    slip_test slip;
    stop_running_test stop_running;
    path_test path;
    step_test step;
    tap_echo_test tap_echo;
    dd_echo_test dd_echo;
    dd_no_tap_test dd_no_tap;
    occupancy_test occupancy;
    int paths;
    int divisor;
    guard_e guard;

    // Paths and guard in the name, as in path2_2k_g8
    if (name.len() == 11 || name.len() == 12) begin
      if (name.substr(
              0, 3
          ) == "path" && name.substr(
              5, 5
          ) == "_" && name.substr(
              8, 9
          ) == "_g") begin
        paths = name.substr(4, 4).atoi();
        divisor = name.substr(10, name.len() - 1).atoi();
        guard = (divisor == 4) ? GUARD_1_4 : (divisor == 8) ? GUARD_1_8 :
            (divisor == 16) ? GUARD_1_16 : GUARD_1_32;
        if ((paths == 1 || paths == 2) && (32 >> guard) == divisor) begin
          if (name.substr(6, 7) == "2k") path = new(env, MODE_2K, guard, paths);
          else if (name.substr(6, 7) == "8k") path = new(env, MODE_8K, guard, paths);
          if (path != null) return path;
        end
      end
    end

    case (name)
      "step_2k": begin
        step = new(env, GUARD_1_8, 1'b0);
        return step;
      end
      "tap_echo_2k": begin
        tap_echo = new(env);
        return tap_echo;
      end
      "dd_echo_2k": begin
        dd_echo = new(env);
        return dd_echo;
      end
      "dd_no_tap_2k": begin
        dd_no_tap = new(env);
        return dd_no_tap;
      end
      "occupancy_8k": begin
        occupancy = new(env, 1'b0);
        return occupancy;
      end
      "occupancy_8k_1d": begin
        occupancy = new(env, 1'b1);
        return occupancy;
      end
      "step_2k_1d": begin
        step = new(env, GUARD_1_32, 1'b1);
        return step;
      end
      "regs_reset": begin
        regs_reset = new(env);
        return regs_reset;
      end
      "regs_tables": begin
        regs_tables = new(env);
        return regs_tables;
      end
      "regs_reset_traffic": begin
        regs_reset_traffic = new(env);
        return regs_reset_traffic;
      end
      "regs_reset_write": begin
        regs_reset_write = new(env);
        return regs_reset_write;
      end
      "reset_ports": begin
        reset_ports = new(env);
        return reset_ports;
      end
      "stop_no_signal": begin
        stop_no_signal = new(env);
        return stop_no_signal;
      end
      "input_pacing": begin
        input_pacing = new(env);
        return input_pacing;
      end
      "irq": begin
        irq = new(env);
        return irq;
      end
      "acq_2k": begin
        acq = new(env, MODE_2K, GUARD_1_4, 1'b0);
        return acq;
      end
      "acq_2k_g32": begin
        acq = new(env, MODE_2K, GUARD_1_32, 1'b0);
        return acq;
      end
      "acq_8k": begin
        acq = new(env, MODE_8K, GUARD_1_32, 1'b0);
        return acq;
      end
      "est_1d_invariant": begin
        acq = new(env, MODE_2K, GUARD_1_32, 1'b1);
        return acq;
      end
      "backpressure_drop": begin
        backpressure_drop = new(env, 1'b0);
        return backpressure_drop;
      end
      "backpressure_drop_tps": begin
        backpressure_drop = new(env, 1'b1);
        return backpressure_drop;
      end
      "epoch_drop_2k": begin
        epoch_drop = new(env, GUARD_1_32);
        return epoch_drop;
      end
      "epoch_drop_2k_g16": begin
        epoch_drop = new(env, GUARD_1_16);
        return epoch_drop;
      end
      "slip_drop": begin
        slip = new(env, 1'b0, 1'b0);
        return slip;
      end
      "slip_insert": begin
        slip = new(env, 1'b1, 1'b0);
        return slip;
      end
      "slip_drop_tps": begin
        slip = new(env, 1'b0, 1'b1);
        return slip;
      end
      "slip_insert_tps": begin
        slip = new(env, 1'b1, 1'b1);
        return slip;
      end
      "stop_running": begin
        stop_running = new(env);
        return stop_running;
      end
      default: begin
        vb_test recorded = create_float_test(name, env);
        vb_test one_dim = create_one_dim_test(name, env);
        vb_test place = create_place_test(name, env);
        vb_test tap_rules = create_tap_rules_test(name, env);
        vb_test alias_trial = create_alias_test(name, env);
        vb_test found;
        if (recorded != null) return recorded;
        if (one_dim != null) return one_dim;
        if (place != null) return place;
        if (tap_rules != null) return tap_rules;
        found = create_occupancy_frame_test(name, env);
        if (found != null) return found;
        found = create_highway_test(name, env);
        if (found != null) return found;
        found = create_highway_echo_test(name, env);
        if (found != null) return found;
        found = create_alias_after_lock_test(name, env);
        if (found != null) return found;
        found = create_cover_test(name, env);
        if (found != null) return found;
        found = create_restart_test(name, env);
        if (found != null) return found;
        found = create_level_test(name, env);
        if (found != null) return found;
        found = create_noise_test(name, env);
        if (found != null) return found;
        found = create_fallback_test(name, env);
        if (found != null) return found;
        found = create_dd_span_test(name, env);
        if (found != null) return found;
        found = create_centre_test(name, env);
        if (found != null) return found;
        found = create_phase_echo_test(name, env);
        if (found != null) return found;
        found = create_early_step_test(name, env);
        if (found != null) return found;
        found = create_tap_drop_test(name, env);
        if (found != null) return found;
        found = create_far_echo_drop_test(name, env);
        if (found != null) return found;
        if (alias_trial != null) return alias_trial;
        found = create_status_test(name, env);
        if (found == null) found = create_restart_fade_test(name, env);
        if (found == null) found = create_event_test(name, env);
        return found;
      end
    endcase
  endfunction

endpackage

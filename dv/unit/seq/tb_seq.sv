// Symbol sequencer against behavioural units and an independent job-list model
module tb_seq;

  import vb_pkg::*;
  import vb_seq_pkg::*;

  localparam int NB = 2;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int CAP_CYCLES = 300;
  localparam int FRAME_SYMBOLS = 68;
  localparam logic [NB-1:0] ALL = '1;

  // Job kinds seen at the unit ports
  typedef enum int {
    K_NONE,
    K_FFT_SAMPLE,
    K_IFFT,
    K_FFT_SET,
    K_MEAS,
    K_EXT_PILOT,
    K_EXT_DATA,
    K_INTERP,
    K_SEARCH_GRID,
    K_SEARCH_FULL,
    K_VALUES,
    K_VALUES_1D,
    K_WRITE,
    K_EQ_FIRST,
    K_EQ_OUT,
    K_TRIAL_WRITE,
    K_TRIAL_EQ,
    K_BAD
  } kind_e;

  // Positions of the job list, in order
  typedef enum int {
    POS_FFT_FIRST,
    POS_MEAS,
    POS_EXT_PILOT,
    POS_INTERP,
    POS_IFFT_GRID,
    POS_SEARCH_GRID,
    POS_VALUES_GRID,
    POS_VALUES_1D,
    POS_TRIAL_WRITE,
    POS_TRIAL_FFT,
    POS_TRIAL_EQ,
    POS_WRITE_GRID,
    POS_FFT_H1,
    POS_REINTERP,
    POS_EQ_FIRST,
    POS_IFFT_DD,
    POS_SEARCH_DD,
    POS_VALUES_DD,
    POS_WRITE_DD,
    POS_FFT_H2,
    POS_REINTERP_DD,
    POS_EQ_OUT,
    POS_FFT_SECOND,
    POS_EXT_DATA,
    POS_END
  } pos_e;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // DUT ports
  logic enable;
  logic stopped;
  logic flush;
  est_mode_e est_mode_in;
  logic dd_enable_in;
  constellation_e constellation_in;
  logic [TAP_W-1:0] tap_cap_in;
  logic [ITER_W-1:0] iter_cap_in;
  logic [SEARCH_WIN_W-1:0] search_win_in;
  logic [31:0] tap_thresh_in;
  logic [31:0] lse_thresh_in;
  logic [DD_CTRL_W-1:0] dd_ctrl_in;
  est_mode_e est_mode_out;
  logic dd_active_out;
  constellation_e constellation_out;
  logic [TAP_W-1:0] tap_cap_out;
  logic [ITER_W-1:0] iter_cap_out;
  logic [SEARCH_WIN_W-1:0] search_win_out;
  logic [31:0] tap_thresh_out;
  logic [31:0] lse_thresh_out;
  logic [DD_CTRL_W-1:0] dd_ctrl_out;
  logic win_start;
  sym_desc_t win_desc;
  logic cap_start;
  logic cap_half;
  logic cap_abort;
  logic [NB-1:0] cap_done;
  logic drop;
  logic meas_valid;
  sym_desc_t meas_desc_out;
  logic meas_ack;
  logic meas_keep;
  sym_desc_t meas_desc_in;
  logic signed [TAU_W-1:0] tau_c_in;
  logic signed [TAU_W-1:0] tau_c_1d_in;
  logic signed [TAU_W-1:0] fint_tau_c;
  logic [NB-1:0] fft_start;
  logic fft_inverse;
  fft_mode_e fft_mode;
  logic fft_src_sample;
  logic fft_src_half;
  logic [NB-1:0] fft_src_set;
  logic [NB-1:0] fft_done;
  logic [NB-1:0][EXP_W-1:0] fft_exp;
  logic [NB-1:0][EST_EXP_W-1:0] est_exp;
  logic [NB-1:0] fft_result_set;
  tm_req_t [NB-1:0] pilot_req;
  tm_req_t [NB-1:0] fint_req;
  tm_req_t [NB-1:0] tapest_req;
  tm_req_t [NB-1:0] dd_req;
  tm_req_t [NB-1:0] eq_req;
  tm_req_t [NB-1:0] fft_req;
  tm_rsp_t [NB-1:0] fft_rsp;
  tm_rsp_t [NB-1:0] pilot_rsp;
  tm_rsp_t [NB-1:0] tapest_rsp;
  tm_rsp_t [NB-1:0] dd_rsp;
  tm_rsp_t [NB-1:0] eq_rsp;
  logic [NB-1:0] tm_rd_set;
  logic [NB-1:0] tm_wr_set;
  logic [NB-1:0] meas_start;
  logic [NB-1:0] meas_done;
  logic [NB-1:0] ext_start;
  logic ext_data;
  logic [NB-1:0] ext_done;
  logic [NB-1:0] tint_start;
  logic [NB-1:0] tint_done;
  logic [NB-1:0] store_start;
  logic [NB-1:0] store_idle;
  logic [NB-1:0] write_start;
  logic [NB-1:0] write_done;
  logic [NB-1:0] read_start;
  logic [NB-1:0] read_done;
  logic [SLOT_W-1:0] tint_wr_slot;
  logic [SLOT_W-1:0] tint_rd_slot;
  logic [NB-1:0] fint_start;
  logic [NB-1:0] fint_done;
  logic [NB-1:0] tap_start;
  tap_op_e tap_op;
  logic tapest_values_1d;
  logic [3:0] values_sweeps;
  logic tapest_trial;
  logic eq_trial;
  logic [DEC_ERR_W-1:0] eq_dec_err;
  logic alias_pending;
  logic alias_armed;
  logic alias_done;
  logic alias_wins;
  est_mode_e grid_est_mode;
  logic [NB-1:0] tap_done;
  logic [NB-1:0][TAP_W-1:0] tap_count;
  logic [NB-1:0][TAP_W-1:0] list_count;
  logic [NB-1:0] tap_fallback;
  logic [NB-1:0] dd_start;
  logic [NB-1:0] dd_done;
  logic eq_start;
  logic eq_final;
  logic eq_done;
  sym_desc_t cur_desc;
  sym_desc_t out_desc;
  logic out_symbol;
  logic occ_clear;
  logic [OCC_W-1:0] occ_last;
  logic [OCC_W-1:0] occ_peak;

  vb_seq #(
      .NUM_BRANCHES(NB)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .o_stopped          (stopped),
      .i_flush            (flush),
      .i_est_mode         (est_mode_in),
      .i_dd_enable        (dd_enable_in),
      .i_constellation    (constellation_in),
      .i_tap_cap          (tap_cap_in),
      .i_iter_cap         (iter_cap_in),
      .i_search_win       (search_win_in),
      .i_tap_thresh       (tap_thresh_in),
      .i_lse_thresh       (lse_thresh_in),
      .i_dd_ctrl          (dd_ctrl_in),
      .o_est_mode         (est_mode_out),
      .o_dd_active        (dd_active_out),
      .o_constellation    (constellation_out),
      .o_tap_cap          (tap_cap_out),
      .o_iter_cap         (iter_cap_out),
      .o_search_win       (search_win_out),
      .o_tap_thresh       (tap_thresh_out),
      .o_lse_thresh       (lse_thresh_out),
      .o_dd_ctrl          (dd_ctrl_out),
      .i_win_start        (win_start),
      .i_win_desc         (win_desc),
      .o_cap_start        (cap_start),
      .o_cap_half         (cap_half),
      .o_cap_abort        (cap_abort),
      .i_cap_done         (cap_done),
      .o_drop             (drop),
      .o_meas_valid       (meas_valid),
      .o_meas_desc        (meas_desc_out),
      .i_meas_ack         (meas_ack),
      .i_meas_keep        (meas_keep),
      .i_meas_desc        (meas_desc_in),
      .i_tau_c            (tau_c_in),
      .i_tau_c_1d         (tau_c_1d_in),
      .o_fint_tau_c       (fint_tau_c),
      .o_fft_start        (fft_start),
      .o_fft_inverse      (fft_inverse),
      .o_fft_mode         (fft_mode),
      .o_fft_src_sample   (fft_src_sample),
      .o_fft_src_half     (fft_src_half),
      .o_fft_src_set      (fft_src_set),
      .i_fft_done         (fft_done),
      .i_fft_result_set   (fft_result_set),
      .i_fft_exp          (fft_exp),
      .i_pilot_tm_req     (pilot_req),
      .i_fint_tm_req      (fint_req),
      .i_tapest_tm_req    (tapest_req),
      .i_dd_tm_req        (dd_req),
      .i_eq_tm_req        (eq_req),
      .o_fft_tm_req       (fft_req),
      .i_fft_tm_rsp       (fft_rsp),
      .o_pilot_tm_rsp     (pilot_rsp),
      .o_tapest_tm_rsp    (tapest_rsp),
      .o_dd_tm_rsp        (dd_rsp),
      .o_eq_tm_rsp        (eq_rsp),
      .o_tm_rd_set        (tm_rd_set),
      .o_tm_wr_set        (tm_wr_set),
      .o_est_exp          (est_exp),
      .o_pilot_meas_start (meas_start),
      .i_pilot_meas_done  (meas_done),
      .o_pilot_ext_start  (ext_start),
      .o_pilot_ext_data   (ext_data),
      .i_pilot_ext_done   (ext_done),
      .o_tint_store_start (store_start),
      .i_tint_store_idle  (store_idle),
      .o_tint_interp_start(tint_start),
      .i_tint_interp_done (tint_done),
      .o_tint_write_start (write_start),
      .i_tint_write_done  (write_done),
      .o_tint_read_start  (read_start),
      .i_tint_read_done   (read_done),
      .o_tint_wr_slot     (tint_wr_slot),
      .o_tint_rd_slot     (tint_rd_slot),
      .o_fint_start       (fint_start),
      .i_fint_done        (fint_done),
      .o_tapest_start     (tap_start),
      .o_tapest_op        (tap_op),
      .o_tapest_values_1d (tapest_values_1d),
      .o_values_sweeps    (values_sweeps),
      .o_tapest_trial     (tapest_trial),
      .o_grid_est_mode    (grid_est_mode),
      .i_tapest_done      (tap_done),
      .i_tapest_taps      (tap_count),
      .i_tapest_fallback  (tap_fallback),
      .i_tapest_count     (list_count),
      .o_dd_start         (dd_start),
      .i_dd_done          (dd_done),
      .o_eq_start         (eq_start),
      .o_eq_final         (eq_final),
      .i_eq_done          (eq_done),
      .o_eq_trial         (eq_trial),
      .i_eq_dec_err       (eq_dec_err),
      .i_alias_pending    (alias_pending),
      .i_alias_armed      (alias_armed),
      .o_alias_done       (alias_done),
      .o_alias_wins       (alias_wins),
      .o_cur_desc         (cur_desc),
      .o_out_desc         (out_desc),
      .o_out_symbol       (out_symbol),
      .i_occ_clear        (occ_clear),
      .o_occ_last         (occ_last),
      .o_occ_peak         (occ_peak)
  );

  // A unit answering each start with done after a random latency
  class unit_model;
    string name;
    int lat_min;
    int lat_max;
    bit busy;
    int remaining;
    int jobs;

    function new(string unit_name, int min_cycles, int max_cycles);
      name = unit_name;
      lat_min = min_cycles;
      lat_max = max_cycles;
      busy = 0;
      jobs = 0;
    endfunction

    function void reset();
      busy = 0;
    endfunction

    function void set_latency(int min_cycles, int max_cycles);
      lat_min = min_cycles;
      lat_max = max_cycles;
    endfunction

    // One clock edge; returns 1 when the job ends at this edge
    function bit tick(bit start);
      if (start) begin
        if (busy) $fatal(1, "%s started while busy", name);
        busy = 1;
        remaining = $urandom_range(lat_max, lat_min);
        jobs++;
        return 0;
      end
      if (busy) begin
        remaining--;
        if (remaining <= 0) begin
          busy = 0;
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  unit_model fft_unit[NB];
  unit_model meas_unit[NB];
  unit_model ext_unit[NB];
  unit_model tint_unit[NB];
  unit_model write_unit[NB];
  unit_model read_unit[NB];
  int store_left[NB];
  unit_model fint_unit[NB];
  unit_model tap_unit[NB];
  unit_model dd_unit[NB];
  unit_model eq_unit;

  // Test controls
  fft_mode_e receiver_mode;
  bit signal_on;
  bit windows_paused;
  int window_gap_min;
  int window_gap_max;
  int slip_rate;
  int skip_rate;
  bit frame_mode;
  int taps_zero_rate;
  int keep_skip_left;
  bit stop_requested;
  bit flush_requested;
  int quiet_cycles;
  bit expect_abort;
  int abort_seen;

  // Counters for the summary
  int cycle;
  int windows;
  int grants;
  int drops;
  int outputs;
  int kept;
  int discarded;
  int slips;
  int measured_only;
  int max_occ;
  int shadow_checks;
  int values_1d_steps = 0;
  int stop_present_checks;
  int stop_absent_checks;
  int stop_job_checks;
  int resets_mid;
  int flushes;
  int mode_checks;

  // Independent model of halves, order, data delay and job list
  bit ref_owned[2];
  bit ref_capturing;
  bit ref_cap_half;
  bit [NB-1:0] ref_cap_done;
  int ref_queue[$];
  sym_desc_t ref_half_desc[2];
  bit ref_active;
  int ref_cur_half;
  sym_desc_t ref_cur_desc;
  pos_e ref_pos;
  bit ref_wait_ack;
  sym_desc_t ref_delay[$];
  bit ref_out_due;
  bit [NB-1:0] ref_taps1;
  bit [NB-1:0] ref_taps2;
  bit [NB-1:0] ref_rejected;
  int fallbacks;
  bit [NB-1:0] ref_set;
  int ref_cir_exp[NB];
  int ref_list_exp[NB];
  int ref_est_exp[NB];
  int exp_checks;
  logic [TAP_W-1:0] ref_tap_cap;
  bit ref_dd;
  est_mode_e ref_est_mode;
  logic [ITER_W-1:0] ref_iter_cap;
  logic [31:0] ref_tap_thresh;
  int ref_tau_c;
  int ref_tau_c_1d;
  int centre_checks;
  int centre_1d_checks;
  int centre_2d_checks;
  int centre_mid_frame;
  int ref_occ_start;
  bit ref_occ_check;
  int ref_occ_expect;
  int ref_occ_peak;
  bit ref_peak_check;
  tm_req_t exp_req[NB];
  int raw_tag;
  int tag_adjust;
  int ack_countdown;
  sym_desc_t ack_desc;
  bit ack_keep;
  logic [EPOCH_W-1:0] loops_epoch;
  logic [TAG_W-1:0] loops_last_tag;
  bit loops_kept_any;
  int kept_adjust;
  int ref_stored_epoch[int];
  int ref_stored_phase[int];
  bit ref_whole;
  int whole_grids;
  int whole_across_gaps;
  int broken_in_row;
  int broken_grids;
  int held_symbols;
  int held_partial;
  kind_e step_kind;
  logic [NB-1:0] step_mask;
  bit step_pending;
  int outstanding;
  bit discard_due;
  bit ref_draining;
  int ignored_windows;
  bit busy_at_stop;
  int discards_seen;
  int tag_adjust_seen;
  int ref_head;
  bit drop_expected;
  int request_cycle;

  // Alias trial: armed lists, the trial error and the results in order
  bit ref_trial;
  bit ref_trial_pend;
  logic [DEC_ERR_W-1:0] ref_trial_err;
  bit want_results[$];
  bit seen_results[$];
  int trials;
  int trial_results;
  int trial_wins;
  int pending_waits;
  int pending_waits_1d;
  int trials_1d;
  bit grid_values;

  function automatic bit any_busy();
    bit result = eq_unit.busy;
    for (int b = 0; b < NB; b++) begin
      result |= fft_unit[b].busy | meas_unit[b].busy | ext_unit[b].busy | tint_unit[b].busy;
      result |= write_unit[b].busy | read_unit[b].busy;
      result |= fint_unit[b].busy | tap_unit[b].busy | dd_unit[b].busy;
    end
    return result;
  endfunction

  // Expected event at a position of the job list
  function automatic void expected_at(input pos_e pos, output kind_e kind,
                                      output logic [NB-1:0] mask);
    mask = ALL;
    case (pos)
      POS_FFT_FIRST, POS_FFT_SECOND: kind = K_FFT_SAMPLE;
      POS_MEAS: kind = K_MEAS;
      POS_EXT_PILOT: kind = K_EXT_PILOT;
      POS_EXT_DATA: kind = K_EXT_DATA;
      POS_INTERP: kind = K_INTERP;
      POS_IFFT_GRID, POS_IFFT_DD: kind = K_IFFT;
      POS_SEARCH_GRID: kind = K_SEARCH_GRID;
      POS_SEARCH_DD: kind = K_SEARCH_FULL;
      POS_VALUES_GRID: begin
        kind = K_VALUES;
        mask = ref_taps1;
      end
      POS_VALUES_1D: begin
        kind = K_VALUES_1D;
        mask = ref_taps1;
      end
      POS_TRIAL_WRITE: begin
        kind = ref_trial ? K_TRIAL_WRITE : K_NONE;
        mask = ref_trial ? ref_taps1 : '0;
      end
      POS_TRIAL_FFT: begin
        kind = ref_trial ? K_FFT_SET : K_NONE;
        mask = ref_trial ? ALL : '0;
      end
      POS_TRIAL_EQ: begin
        kind = ref_trial ? K_TRIAL_EQ : K_NONE;
        mask = ref_trial ? ALL : '0;
      end
      POS_WRITE_GRID: begin
        kind = K_WRITE;
        mask = ref_taps1;
      end
      POS_FFT_H1: begin
        kind = K_FFT_SET;
        mask = ref_taps1;
      end
      POS_REINTERP: begin
        kind = K_INTERP;
        mask = ~ref_taps1;
      end
      POS_EQ_FIRST: kind = K_EQ_FIRST;
      POS_VALUES_DD: begin
        kind = K_VALUES;
        mask = ref_taps2;
      end
      POS_WRITE_DD: begin
        kind = K_WRITE;
        mask = ref_taps1 | ref_taps2;
      end
      POS_FFT_H2: begin
        kind = K_FFT_SET;
        mask = ref_taps1 | ref_taps2;
      end
      POS_REINTERP_DD: begin
        kind = K_INTERP;
        mask = ~(ref_taps1 | ref_taps2);
      end
      POS_EQ_OUT: kind = K_EQ_OUT;
      default: begin
        kind = K_NONE;
        mask = '0;
      end
    endcase
  endfunction

  function automatic bit ref_grid_search();
    return (ref_tap_cap != 0) && ref_whole;
  endfunction

  // Estimation mode of the grid jobs in the current step
  function automatic est_mode_e ref_grid_mode();
    if (ref_pos != POS_INTERP || ref_tap_cap == 0) return ref_est_mode;
    return ref_whole ? EST_2D : EST_1D;
  endfunction

  // Every pilot phase is carried by a stored symbol of the output symbol's
  // epoch, either up to it or at most three tags after it
  function automatic bit grid_whole(input sym_desc_t desc);
    int tag = int'(desc.tag);
    bit [3:0] mask = '0;
    int key = tag;
    mask[ref_stored_phase[tag]] = 1'b1;
    while (ref_stored_epoch.prev(key) && ref_stored_epoch[key] == int'(desc.epoch))
      mask[ref_stored_phase[key]] = 1'b1;
    key = tag;
    while (ref_stored_epoch.next(key) && ref_stored_epoch[key] == int'(desc.epoch) && key - tag <= 3)
      mask[ref_stored_phase[key]] = 1'b1;
    return mask == 4'hF;
  endfunction

  // Four stored symbols in a row around the output symbol share its epoch
  function automatic bit stored_in_row(input sym_desc_t desc);
    int count = 1;
    int key = int'(desc.tag);
    while (ref_stored_epoch.prev(key) && ref_stored_epoch[key] == int'(desc.epoch)) count++;
    key = int'(desc.tag);
    while (ref_stored_epoch.next(key) && ref_stored_epoch[key] == int'(desc.epoch)) count++;
    return count >= 4;
  endfunction

  // Four consecutive tags around the output symbol are stored in its epoch
  function automatic bit tags_in_row(input sym_desc_t desc);
    int low = int'(desc.tag);
    int high = int'(desc.tag);
    while (ref_stored_epoch.exists(low - 1) && ref_stored_epoch[low-1] == int'(desc.epoch)) low--;
    while (ref_stored_epoch.exists(high + 1) && ref_stored_epoch[high+1] == int'(desc.epoch)) high++;
    return (high - low + 1) >= 4;
  endfunction

  function automatic pos_e next_pos(input pos_e pos);
    case (pos)
      POS_EXT_PILOT: return ref_out_due ? POS_INTERP : POS_FFT_SECOND;
      POS_INTERP:
      return ref_grid_search() ? POS_IFFT_GRID : (ref_taps1 != '0 ? POS_VALUES_1D : POS_EQ_OUT);
      POS_SEARCH_GRID: return (ref_est_mode == EST_1D) ? POS_VALUES_1D : POS_VALUES_GRID;
      POS_VALUES_GRID: return ref_trial ? POS_TRIAL_WRITE : POS_WRITE_GRID;
      POS_VALUES_1D: return ref_trial ? POS_TRIAL_WRITE : POS_WRITE_GRID;
      POS_FFT_H1: return ref_grid_search() ? POS_REINTERP : POS_EQ_OUT;
      POS_REINTERP: return ref_dd ? POS_EQ_FIRST : POS_EQ_OUT;
      POS_EXT_DATA: return POS_END;
      default: return pos_e'(int'(pos) + 1);
    endcase
  endfunction

  // Event at the unit ports this cycle
  function automatic void observed(output kind_e kind, output logic [NB-1:0] mask);
    int count = 0;
    kind = K_NONE;
    mask = '0;
    if (fft_start != '0) begin
      count++;
      mask = fft_start;
      kind = fft_src_sample ? K_FFT_SAMPLE : (fft_inverse ? K_IFFT : K_FFT_SET);
    end
    if (meas_start != '0) begin
      count++;
      mask = meas_start;
      kind = K_MEAS;
    end
    if (ext_start != '0) begin
      count++;
      mask = ext_start;
      kind = ext_data ? K_EXT_DATA : K_EXT_PILOT;
    end
    // The one-dimensional values step streams the pilot store to the tap unit
    if (tapest_values_1d && (tap_start != '0)) begin
      count++;
      mask = tap_start;
      kind = (tint_start == tap_start && fint_start == '0) ? K_VALUES_1D : K_BAD;
    end else if ((tint_start != '0) || (fint_start != '0)) begin
      count++;
      mask = tint_start;
      kind = (tint_start == fint_start) ? K_INTERP : K_BAD;
    end
    if (tap_start != '0 && !tapest_values_1d) begin
      count++;
      mask = tap_start;
      case (tap_op)
        TAP_OP_SEARCH_GRID: kind = K_SEARCH_GRID;
        TAP_OP_SEARCH_FULL: kind = K_SEARCH_FULL;
        TAP_OP_VALUES: kind = K_VALUES;
        default: kind = tapest_trial ? K_TRIAL_WRITE : K_WRITE;
      endcase
    end
    if (tapest_trial && tap_start != '0 && tap_op != TAP_OP_WRITE) kind = K_BAD;
    if (eq_start && eq_trial) begin
      count++;
      mask = ALL;
      kind = (!eq_final && dd_start == '0) ? K_TRIAL_EQ : K_BAD;
    end else if (eq_start) begin
      count++;
      mask = eq_final ? ALL : dd_start;
      kind = eq_final ? ((dd_start == '0) ? K_EQ_OUT : K_BAD) : K_EQ_FIRST;
    end else if (dd_start != '0) begin
      count++;
      kind = K_BAD;
    end
    // Data-delay jobs go with the extraction and equalizer steps
    if (store_start != ((ext_start != '0 && !ext_data) ? ext_start : '0)) kind = K_BAD;
    if (write_start != ((ext_start != '0 && ext_data) ? ext_start : '0)) kind = K_BAD;
    if (read_start != (eq_start ? ALL : '0)) kind = K_BAD;
    if (count > 1) kind = K_BAD;
  endfunction

  function automatic void ref_reset();
    ref_owned = '{0, 0};
    ref_capturing = 0;
    ref_cap_done = '0;
    ref_queue.delete();
    ref_active   = 0;
    ref_wait_ack = 0;
    ref_delay.delete();
    ref_stored_epoch.delete();
    ref_stored_phase.delete();
    ref_whole = 0;
    ref_set = '0;
    ref_rejected = '0;
    ref_cir_exp = '{default: 0};
    ref_list_exp = '{default: 0};
    ref_est_exp = '{default: 0};
    ref_occ_check = 0;
    ref_peak_check = 0;
    ack_countdown = 0;
    step_pending = 0;
    outstanding = 0;
    ref_head = 0;
    ref_occ_peak = 0;
    discard_due = 0;
    step_kind = K_NONE;
    ref_tap_cap = '0;
    ref_iter_cap = '0;
    ref_est_mode = EST_2D;
    ref_tap_thresh = '0;
    ref_dd = 0;
    ref_tau_c = 0;
    ref_tau_c_1d = 0;
    drop_expected = 0;
    ref_trial = 0;
    ref_trial_pend = 0;
    want_results.delete();
    seen_results.delete();
    for (int b = 0; b < NB; b++) begin
      exp_req[b] = '0;
    end
  endfunction

  function automatic void ref_discard();
    discarded += ref_delay.size() + (ref_active && ref_pos > POS_MEAS ? 1 : 0);
    ref_owned = '{0, 0};
    ref_capturing = 0;
    ref_queue.delete();
    ref_active   = 0;
    ref_wait_ack = 0;
    ref_delay.delete();
    ref_stored_epoch.delete();
    ref_stored_phase.delete();
    ack_countdown = 0;
    ref_trial_pend = 0;
    // A step already started drains without effect
    step_kind = K_NONE;
  endfunction

  function automatic tm_req_t random_req();
    tm_req_t req;
    req.valid = 1'b1;
    req.write = 1'($urandom);
    req.set   = 1'($urandom);
    req.group = GROUP_W'($urandom);
    for (int i = 0; i < 4; i++) begin
      req.wdata[i] = CPLX18_W'($urandom);
    end
    return req;
  endfunction

  // An idle client leaves random fields standing beside its low valid
  function automatic tm_req_t idle_req();
    tm_req_t req = random_req();
    req.valid = 1'b0;
    return req;
  endfunction

  function automatic tm_req_t valid_only(tm_req_t req);
    return req.valid ? req : '0;
  endfunction

  // Shadowed inputs change only while no extraction runs
  task automatic shuffle_shadow();
    bit ext_busy = 0;
    for (int b = 0; b < NB; b++) ext_busy |= ext_unit[b].busy;
    if (ext_busy || (ext_start != '0)) return;
    est_mode_in <= est_mode_e'($urandom_range(1, 0));
    dd_enable_in <= 1'($urandom);
    constellation_in <= constellation_e'($urandom_range(2, 0));
    tap_cap_in <= ($urandom_range(3, 0) == 0) ? '0 : TAP_W'($urandom_range(32, 1));
    iter_cap_in <= ITER_W'($urandom_range(48, 0));
    search_win_in <= SEARCH_WIN_W'($urandom);
    tap_thresh_in <= $urandom;
    lse_thresh_in <= $urandom;
    dd_ctrl_in <= DD_CTRL_W'($urandom);
  endtask

  // Both centres move with the channel, under the same rule as the shadowed inputs
  task automatic move_centre();
    bit ext_busy = 0;
    for (int b = 0; b < NB; b++) ext_busy |= ext_unit[b].busy;
    if (ext_busy || (ext_start != '0)) return;
    tau_c_in <= TAU_W'($urandom_range(1400, 0) - 700);
    tau_c_1d_in <= TAU_W'($urandom_range(1400, 0) - 700);
  endtask

  // Window source standing in for the loops
  int window_wait;

  // The descriptor always carries the receiver mode, as the loops hold it
  always_ff @(posedge clk) begin
    win_start <= 1'b0;
    win_desc.mode <= receiver_mode;
    if (!rst_n) begin
      window_wait <= 20;
    end else if (signal_on && !windows_paused) begin
      if (window_wait <= 0) begin
        win_start <= 1'b1;
        win_desc <= '0;
        win_desc.tag <= TAG_W'(raw_tag);
        win_desc.mode <= receiver_mode;
        win_desc.pilot_phase <= 2'(raw_tag);
        raw_tag <= raw_tag + 1;
        windows <= windows + 1;
        window_wait <= $urandom_range(window_gap_max, window_gap_min);
      end else begin
        window_wait <= window_wait - 1;
      end
    end
  end

  // Capture of every branch, stalled while the signal is absent. Like the
  // sample buffer, it takes its length from the transform mode at the start.
  int cap_left[NB];

  always_ff @(posedge clk) begin
    cap_done <= '0;
    for (int b = 0; b < NB; b++) begin
      if (!rst_n || cap_abort) begin
        cap_left[b] <= 0;
      end else if (cap_start) begin
        cap_left[b] <= ((fft_mode == MODE_8K) ? CAP_CYCLES : CAP_CYCLES / 4) +
            b * $urandom_range(6, 0);
      end else if (cap_left[b] > 0 && signal_on) begin
        if (cap_left[b] == 1) cap_done[b] <= 1'b1;
        cap_left[b] <= cap_left[b] - 1;
      end
    end
  end

  // Unit models and their transform-memory requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NB; b++) begin
        fft_unit[b].reset();
        meas_unit[b].reset();
        ext_unit[b].reset();
        tint_unit[b].reset();
        write_unit[b].reset();
        read_unit[b].reset();
        store_left[b] = 0;
        fint_unit[b].reset();
        tap_unit[b].reset();
        dd_unit[b].reset();
      end
      eq_unit.reset();
      fft_done <= '0;
      meas_done <= '0;
      ext_done <= '0;
      tint_done <= '0;
      write_done <= '0;
      read_done <= '0;
      store_idle <= '0;
      fint_done <= '0;
      tap_done <= '0;
      tap_fallback <= '0;
      list_count <= '0;
      dd_done <= '0;
      eq_done <= 1'b0;
      pilot_req <= '0;
      fint_req <= '0;
      tapest_req <= '0;
      dd_req <= '0;
      eq_req <= '0;
    end else begin
      bit eq_ended;
      logic [TAP_W-1:0] count;
      eq_ended = eq_unit.tick(eq_start);
      eq_done <= eq_ended;
      // Few distinct errors, so that ties and both outcomes are common
      if (eq_ended) eq_dec_err <= DEC_ERR_W'($urandom_range(3, 0));
      for (int b = 0; b < NB; b++) begin
        bit ended;
        ended = fft_unit[b].tick(fft_start[b]);
        fft_done[b] <= ended;
        fft_result_set[b] <= 1'($urandom);
        fft_exp[b] <= EXP_W'($urandom_range(20 + 14, 0) - 14);
        meas_done[b] <= meas_unit[b].tick(meas_start[b]);
        ext_done[b] <= ext_unit[b].tick(ext_start[b]);
        tint_done[b] <= tint_unit[b].tick(tint_start[b]);
        write_done[b] <= write_unit[b].tick(write_start[b]);
        read_done[b] <= read_unit[b].tick(read_start[b]);
        if (store_start[b]) store_left[b] = $urandom_range(40, 0);
        else if (store_left[b] > 0) store_left[b]--;
        store_idle[b] <= (store_left[b] == 0) && !store_start[b];
        fint_done[b]  <= fint_unit[b].tick(fint_start[b]);
        ended = tap_unit[b].tick(tap_start[b]);
        tap_done[b] <= ended;
        count = ($urandom_range(taps_zero_rate, 0) == 0) ? '0 : TAP_W'($urandom_range(32, 1));
        tap_count[b] <= count;
        // Only a search with taps can fall back
        tap_fallback[b] <= (count != '0) && ($urandom_range(5, 0) == 0);
        dd_done[b] <= dd_unit[b].tick(dd_start[b]);
        // The held list changes far from the decisions that read it
        if (ext_start[b]) begin
          list_count[b] <= ($urandom_range(2, 0) == 0) ? '0 : TAP_W'($urandom_range(32, 1));
        end

        pilot_req[b] <= ((meas_unit[b].busy || ext_unit[b].busy) && $urandom_range(
            3, 0
        ) == 0) ? random_req() : idle_req();
        fint_req[b] <= (fint_unit[b].busy && $urandom_range(3, 0) == 0) ? random_req() : idle_req();
        tapest_req[b] <= (tap_unit[b].busy && $urandom_range(
            3, 0
        ) == 0) ? random_req() : idle_req();
        dd_req[b] <= (dd_unit[b].busy && cycle[0] && $urandom_range(
            1, 0
        ) == 0) ? random_req() : idle_req();
        eq_req[b] <= (eq_unit.busy && !cycle[0] && $urandom_range(
            1, 0
        ) == 0) ? random_req() : idle_req();
      end
    end
  end

  // Loops side of the alias trial: each grid search may arm its list, and the
  // check of the list sometimes outlasts the tap values
  int pending_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alias_armed <= 1'b0;
      pending_left <= 0;
    end else if (tap_start != '0 && tap_op == TAP_OP_SEARCH_GRID && !tapest_values_1d) begin
      alias_armed <= ($urandom_range(1, 0) == 0);
      pending_left <= $urandom_range(120, 1);
    end else if (pending_left > 0) begin
      pending_left <= pending_left - 1;
    end
  end

  assign alias_pending = (pending_left > 0);

  // Transform memory answering every forwarded read after TM_RD_LAT cycles,
  // with the reads of each client remembered for the response check
  logic [TM_RD_LAT-1:0][NB-1:0] mem_read_r;
  logic [TM_RD_LAT-1:0][NB-1:0][3:0] client_read_r;
  int responses_checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_read_r <= '0;
      client_read_r <= '0;
    end else begin
      mem_read_r <= {mem_read_r[TM_RD_LAT-2:0], NB'(0)};
      client_read_r <= {client_read_r[TM_RD_LAT-2:0], (NB * 4)'(0)};
      for (int b = 0; b < NB; b++) begin
        mem_read_r[0][b] <= fft_req[b].valid && !fft_req[b].write;
        client_read_r[0][b] <= {
          eq_req[b].valid && !eq_req[b].write,
          dd_req[b].valid && !dd_req[b].write,
          tapest_req[b].valid && !tapest_req[b].write,
          pilot_req[b].valid && !pilot_req[b].write
        };
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      fft_rsp[b].valid = mem_read_r[TM_RD_LAT-1][b];
      fft_rsp[b].rdata = {4{CPLX18_W'(cycle * 7 + b)}};
    end
  end

  // Loops model acknowledging each measurement with the final descriptor
  always_ff @(posedge clk) begin
    meas_ack <= 1'b0;
    if (!rst_n || stop_requested || flush_requested) begin
      ack_countdown <= 0;
      loops_kept_any <= 1'b0;
    end else if (meas_valid) begin
      sym_desc_t desc;
      int steps;
      bit keep;
      desc  = meas_desc_out;
      steps = 0;
      keep  = 1'b0;
      if (keep_skip_left > 0) begin
        keep_skip_left <= keep_skip_left - 1;
      end else begin
        keep = ($urandom_range(skip_rate, 0) != 0);
        if ($urandom_range(slip_rate, 0) == 0) begin
          steps = $urandom_range(3, 1);
        end
      end
      ack_keep <= keep;
      tag_adjust <= tag_adjust + steps;
      desc.tag = meas_desc_out.tag + TAG_W'(tag_adjust + steps);

      // The first kept symbol, a slip and a gap of more than 8 tags open an
      // epoch, shorter drops keep it
      desc.epoch = loops_epoch;
      if (keep) begin
        if (!loops_kept_any || (tag_adjust + steps) != kept_adjust ||
            TAG_W'(desc.tag - loops_last_tag) > TAG_W'(8)) begin
          desc.epoch = loops_epoch + 1'b1;
          loops_epoch <= loops_epoch + 1'b1;
        end
        loops_last_tag <= desc.tag;
        loops_kept_any <= 1'b1;
        kept_adjust <= tag_adjust + steps;
      end
      desc.frame_sync = frame_mode;
      desc.sym_in_frame = frame_mode ? SYM_IN_FRAME_W'(int'(desc.tag) % FRAME_SYMBOLS) : '0;
      ack_desc <= desc;
      ack_countdown <= $urandom_range(20, 1);
    end else if (ack_countdown > 0) begin
      if (ack_countdown == 1) begin
        meas_ack <= 1'b1;
        meas_keep <= ack_keep;
        meas_desc_in <= ack_desc;
      end
      ack_countdown <= ack_countdown - 1;
    end
  end

  // Scoreboard
  always @(posedge clk) begin
    kind_e kind;
    kind_e want;
    logic [NB-1:0] mask;
    logic [NB-1:0] want_mask;

    cycle <= cycle + 1;
    if (!rst_n) begin
      ref_reset();
    end else begin
      // The owner's request appears in the same cycle
      for (int b = 0; b < NB; b++) begin
        exp_req[b] = valid_only(pilot_req[b]) | valid_only(fint_req[b]) |
            valid_only(tapest_req[b]) | valid_only(dd_req[b]) | valid_only(eq_req[b]);
        if (fft_req[b].valid !== exp_req[b].valid ||
            (exp_req[b].valid && fft_req[b] !== exp_req[b])) begin
          $fatal(1, "branch %0d transform-memory request mismatch at cycle %0d", b, cycle);
        end
      end

      // Each response goes to the client that asked for it, and only there
      for (int b = 0; b < NB; b++) begin
        logic [3:0] got;
        got = {eq_rsp[b].valid, dd_rsp[b].valid, tapest_rsp[b].valid, pilot_rsp[b].valid};
        if (got !== client_read_r[TM_RD_LAT-1][b]) begin
          $fatal(1, "branch %0d responses %b, expected %b (eq, dd, tapest, pilot) at cycle %0d", b,
                 got, client_read_r[TM_RD_LAT-1][b], cycle);
        end
        if (got != '0 && (pilot_rsp[b].rdata !== fft_rsp[b].rdata ||
                          eq_rsp[b].rdata !== fft_rsp[b].rdata)) begin
          $fatal(1, "branch %0d response data changed on its way at cycle %0d", b, cycle);
        end
        responses_checked += $countones(got);
      end

      // Occupancy of the symbol that ended last cycle
      if (ref_occ_check) begin
        if (int'(occ_last) != ref_occ_expect) begin
          $fatal(1, "occupancy %0d, expected %0d", occ_last, ref_occ_expect);
        end
        ref_occ_check = 0;
      end
      if (ref_peak_check) begin
        if (int'(occ_peak) != ref_occ_peak) begin
          $fatal(1, "peak occupancy %0d, expected %0d", occ_peak, ref_occ_peak);
        end
        ref_peak_check = 0;
      end

      // Window grant or drop
      if (drop != drop_expected && !stop_requested && !flush_requested) begin
        $fatal(1, "drop flag %0b, expected %0b at cycle %0d", drop, drop_expected, cycle);
      end
      ref_draining = step_pending && (step_kind == K_NONE);
      drop_expected = win_start && !stop_requested && !flush_requested && !stopped &&
          !ref_draining && (ref_capturing || (ref_owned[0] && ref_owned[1]));
      if (win_start && ref_draining && !stopped) begin
        // Windows are ignored while a discarded job drains
        if (cap_start) $fatal(1, "window %0d granted while a discarded job drains", win_desc.tag);
        ignored_windows++;
      end else if (win_start && !stop_requested && !flush_requested && !stopped) begin
        bit want_grant;
        int want_half;
        want_grant = !ref_capturing && !(ref_owned[0] && ref_owned[1]);
        want_half  = ref_owned[0] ? 1 : 0;
        if (want_grant) begin
          if (!cap_start || cap_half != 1'(want_half)) begin
            $fatal(1, "window %0d not granted half %0d", win_desc.tag, want_half);
          end
          if (fft_mode != win_desc.mode) begin
            $fatal(1, "window %0d of mode %0d captured with transform mode %0d", win_desc.tag,
                   win_desc.mode, fft_mode);
          end
          mode_checks++;
          ref_owned[want_half] = 1;
          ref_capturing = 1;
          ref_cap_half = 1'(want_half);
          ref_cap_done = '0;
          ref_half_desc[want_half] = win_desc;
          ref_queue.push_back(want_half);
          grants++;
        end else begin
          if (cap_start) $fatal(1, "window %0d granted with no free half", win_desc.tag);
          drops++;
        end
      end else if (cap_start && !stop_requested && !flush_requested) begin
        $fatal(1, "capture granted without an accepted window");
      end

      if (cap_abort) begin
        if (!expect_abort) $fatal(1, "unexpected capture abort");
        abort_seen++;
      end

      // Capture completion
      if (ref_capturing) begin
        ref_cap_done |= cap_done;
        if (ref_cap_done == ALL) ref_capturing = 0;
      end

      if (occ_clear) begin
        ref_occ_peak   = 0;
        ref_peak_check = 1;
      end

      // Results the list depends on, as the models report them
      for (int b = 0; b < NB; b++) begin
        if (fft_done[b]) ref_set[b] = fft_result_set[b];
        // A search falls back only with taps. A full-density fallback has
        // replaced the grid list too, and a list that fell back is not taken
        // by a later symbol without a whole grid until a search commits again.
        if (tap_done[b] && (step_kind == K_SEARCH_GRID || step_kind == K_SEARCH_FULL) &&
            tap_count[b] != 0) begin
          ref_rejected[b] = tap_fallback[b];
          if (tap_fallback[b]) fallbacks++;
        end
        if (tap_done[b] && step_kind == K_SEARCH_GRID)
          ref_taps1[b] = (tap_count[b] != 0) && !tap_fallback[b];
        if (tap_done[b] && step_kind == K_SEARCH_FULL) begin
          ref_taps2[b] = (tap_count[b] != 0) && !tap_fallback[b];
          if (tap_count[b] != 0 && tap_fallback[b]) ref_taps1[b] = 0;
        end

        // Estimate exponent: the inverse transform, the half-scale list it gave and the
        // vector transform
        if (fft_done[b] && step_kind == K_IFFT) ref_cir_exp[b] = int'($signed(fft_exp[b]));
        if (tap_done[b] && (step_kind == K_SEARCH_GRID || step_kind == K_SEARCH_FULL) &&
            tap_count[b] != 0)
          ref_list_exp[b] = ref_cir_exp[b] + 1;
        if (fft_done[b] && step_kind == K_FFT_SET)
          ref_est_exp[b] = ref_list_exp[b] + int'($signed(
              fft_exp[b]
          )) - ((ref_cur_desc.mode == MODE_8K) ? 13 : 11);
      end

      // Completion of the running step, from the done pulses
      outstanding -= $countones(
          {
            fft_done,
            meas_done,
            ext_done,
            tint_done,
            fint_done,
            tap_done,
            dd_done,
            eq_done,
            write_done,
            read_done
          }
      );
      if (outstanding < 0) $fatal(1, "done from a unit that was not started at cycle %0d", cycle);
      // Tap values of a grid search, from the grid or from own pilots
      grid_values = (step_kind == K_VALUES && ref_pos == POS_VALUES_GRID) ||
          (step_kind == K_VALUES_1D && ref_pos == POS_VALUES_1D);
      if (step_pending && outstanding == 0 && grid_values && alias_pending) begin
        pending_waits++;
        if (ref_pos == POS_VALUES_1D) pending_waits_1d++;
      end
      if (step_pending && outstanding == 0 && (step_kind != K_EXT_PILOT || store_idle == ALL) &&
          !(grid_values && alias_pending)) begin
        step_pending = 0;
        // A values step with no branch is skipped, and no trial follows it
        if (step_kind == K_SEARCH_GRID) ref_trial = 0;
        if (grid_values) begin
          ref_trial = alias_armed && (ref_taps1 == ALL) && ref_grid_search();
          if (ref_trial) trials++;
          if (ref_trial && ref_pos == POS_VALUES_1D) trials_1d++;
        end
        if (step_kind == K_TRIAL_EQ) begin
          ref_trial_err  = eq_dec_err;
          ref_trial_pend = 1;
        end
        if ((step_kind == K_EQ_FIRST || step_kind == K_EQ_OUT) && ref_trial_pend) begin
          ref_trial_pend = 0;
          if (!discard_due) want_results.push_back(ref_trial_err < eq_dec_err);
        end
        case (step_kind)
          K_MEAS:  ref_wait_ack = 1;
          K_EXT_PILOT: begin
            ref_out_due = (ref_delay.size() == DELAY_SLOTS);
            ref_stored_epoch[int'(ref_cur_desc.tag)] = int'(ref_cur_desc.epoch);
            ref_stored_phase[int'(ref_cur_desc.tag)] = int'(ref_cur_desc.pilot_phase);
            ref_whole = ref_out_due && grid_whole(ref_delay[0]);
            if (ref_out_due) begin
              if (ref_delay[0].frame_sync && ref_delay[0].sym_in_frame != 0 &&
                  (int'(tau_c_in) != ref_tau_c || int'(tau_c_1d_in) != ref_tau_c_1d)) begin
                centre_mid_frame++;
              end
              ref_tau_c = int'(tau_c_in);
              ref_tau_c_1d = int'(tau_c_1d_in);
            end
            if (ref_out_due && (!ref_delay[0].frame_sync || ref_delay[0].sym_in_frame == 0)) begin
              ref_tap_cap = tap_cap_in;
              ref_iter_cap = iter_cap_in;
              ref_est_mode = est_mode_in;
              ref_tap_thresh = tap_thresh_in;
              ref_dd = dd_enable_in;
            end
          end
          K_INTERP, K_WRITE, K_EQ_FIRST, K_TRIAL_WRITE: begin
            ref_set ^= step_mask;
            // Without a whole grid, the branches that hold a list estimate from it
            if (step_kind == K_INTERP && ref_pos == POS_INTERP && !ref_grid_search()) begin
              for (int b = 0; b < NB; b++)
                ref_taps1[b] = (ref_tap_cap != 0) && (list_count[b] != 0) && !ref_rejected[b];
              if (ref_tap_cap != 0 && ref_taps1 != '0) held_symbols++;
              if (ref_tap_cap != 0 && ref_taps1 != '0 && ref_taps1 != ALL) held_partial++;
            end
            if (step_kind == K_INTERP) begin
              for (int b = 0; b < NB; b++) if (step_mask[b]) ref_est_exp[b] = 0;
            end
          end
          K_EQ_OUT: begin
            void'(ref_delay.pop_front());
            ref_head = (ref_head + 1) % 3;
            outputs++;
          end
          K_FFT_SAMPLE: begin
            if (ref_pos == POS_FFT_SECOND) ref_owned[ref_cur_half] = 0;
          end
          K_EXT_DATA: begin
            ref_delay.push_back(ref_cur_desc);
            ref_active = 0;
            ref_occ_expect = cycle - ref_occ_start + 1;
            ref_occ_check = 1;
            if (ref_occ_expect > ref_occ_peak) ref_occ_peak = ref_occ_expect;
            ref_peak_check = 1;
            if (ref_occ_expect > max_occ) max_occ = ref_occ_expect;
          end
          default: ;
        endcase
      end

      // Trial results in order, each within a few cycles of its equalization
      if (alias_done) seen_results.push_back(alias_wins);
      while (want_results.size() != 0 && seen_results.size() != 0) begin
        bit want_wins;
        bit got_wins;
        want_wins = want_results.pop_front();
        got_wins  = seen_results.pop_front();
        trial_results++;
        if (got_wins) trial_wins++;
        if (want_wins != got_wins)
          $fatal(1, "alias trial result %0b, expected %0b at cycle %0d", got_wins, want_wins, cycle);
      end
      if (want_results.size() > 1 || seen_results.size() > 1)
        $fatal(1, "alias trial results out of step at cycle %0d (%0d expected, %0d seen)", cycle,
               want_results.size(), seen_results.size());

      // Measurement ack
      if (meas_ack && ref_wait_ack) begin
        ref_wait_ack = 0;
        measured_only += meas_keep ? 0 : 1;
        if (meas_keep) begin
          kept++;
          if (meas_desc_in.tag != ref_cur_desc.tag + TAG_W'(tag_adjust_seen)) slips++;
          tag_adjust_seen = int'(meas_desc_in.tag - ref_cur_desc.tag);
          ref_cur_desc = meas_desc_in;
        end else begin
          ref_owned[ref_cur_half] = 0;
          ref_active = 0;
        end
      end

      // Job-list events
      observed(kind, mask);
      if (kind == K_BAD) $fatal(1, "illegal combination of starts at cycle %0d", cycle);
      if (kind != K_NONE) begin
        if (step_pending) $fatal(1, "step started while the previous step runs");
        if ((stop_requested || flush_requested) && cycle > request_cycle + 2) begin
          $fatal(1, "step started after a stop or flush request");
        end
        if (!ref_active) begin
          if (kind != K_FFT_SAMPLE) $fatal(1, "symbol does not begin with its transform");
          if (ref_queue.size() == 0) $fatal(1, "symbol started with no captured half");
          ref_cur_half = ref_queue.pop_front();
          if (ref_capturing && ref_cap_half == 1'(ref_cur_half)) begin
            $fatal(1, "symbol started before its capture ended");
          end
          ref_cur_desc = ref_half_desc[ref_cur_half];
          ref_active = 1;
          ref_pos = POS_FFT_FIRST;
          ref_occ_start = cycle;
        end else begin
          if (ref_wait_ack) $fatal(1, "step started before the measurement ack");
          ref_pos = next_pos(ref_pos);
          expected_at(ref_pos, want, want_mask);
          while (want_mask == '0 && ref_pos != POS_END) begin
            ref_pos = next_pos(ref_pos);
            expected_at(ref_pos, want, want_mask);
          end
        end
        expected_at(ref_pos, want, want_mask);
        if (kind != want || mask != want_mask) begin
          $fatal(1, "step %s mask %b, expected %s mask %b (position %s)", kind.name(), mask,
                 want.name(), want_mask, ref_pos.name());
        end
        if ((kind == K_FFT_SAMPLE || kind == K_IFFT || kind == K_FFT_SET) &&
            fft_mode != ref_cur_desc.mode) begin
          $fatal(1, "transform of mode %0d for a symbol of mode %0d", fft_mode, ref_cur_desc.mode);
        end
        if (kind == K_FFT_SAMPLE && fft_src_half != 1'(ref_cur_half)) begin
          $fatal(1, "transform reads half %0d, expected %0d", fft_src_half, ref_cur_half);
        end
        if ((kind == K_IFFT || kind == K_FFT_SET) && ((fft_src_set ^ ref_set) & mask) != '0) begin
          $fatal(1, "transform reads set %b, expected %b", fft_src_set, ref_set);
        end
        if (kind == K_EXT_DATA && tint_wr_slot !== 2'((ref_head + ref_delay.size()) % 3)) begin
          $fatal(1, "data written to slot %0d", tint_wr_slot);
        end
        if (kind == K_EQ_FIRST || kind == K_EQ_OUT || kind == K_TRIAL_EQ) begin
          exp_checks++;
          for (int b = 0; b < NB; b++) begin
            if (int'($signed(est_exp[b])) != ref_est_exp[b]) begin
              $fatal(1, "%s on branch %0d with estimate exponent %0d, expected %0d", kind.name(),
                     b, $signed(est_exp[b]), ref_est_exp[b]);
            end
          end
        end
        if (kind == K_EQ_OUT && tint_rd_slot !== 2'(ref_head)) begin
          $fatal(1, "output read from slot %0d, expected %0d", tint_rd_slot, ref_head);
        end
        if (kind == K_VALUES_1D) values_1d_steps++;
        if (kind == K_VALUES_1D && grid_est_mode != EST_1D)
          $fatal(1, "own-pilot tap values of output tag %0d with a grid in mode %0d", out_desc.tag,
                 grid_est_mode);
        if (kind == K_VALUES_1D &&
            int'(values_sweeps) != (ref_grid_search() ? int'(dd_ctrl_out[11:8]) : 12))
          $fatal(1, "own-pilot tap values of output tag %0d with %0d sweeps", out_desc.tag,
                 values_sweeps);
        if (kind == K_INTERP && grid_est_mode !=
            ref_grid_mode()) begin
          $fatal(1, "grid jobs of output tag %0d in estimation mode %0d", out_desc.tag,
                 grid_est_mode);
        end
        // Interpolations that become the estimate take the unclamped centre,
        // and only the grid interpolation for the search takes the grid centre
        if (kind == K_INTERP || kind == K_SEARCH_GRID || kind == K_SEARCH_FULL || kind == K_VALUES) begin
          int want_tau;
          bit kept;
          kept = (kind == K_INTERP) &&
              !(ref_pos == POS_INTERP && ref_tap_cap != 0 && ref_whole);
          want_tau = kept ? ref_tau_c_1d : ref_tau_c;
          centre_checks++;
          if (kept && ref_est_mode == EST_1D) centre_1d_checks++;
          if (kept && ref_est_mode == EST_2D) centre_2d_checks++;
          if (int'(fint_tau_c) != want_tau) begin
            $fatal(1, "%s of output tag %0d with centre %0d, expected %0d (%s)", kind.name(),
                   out_desc.tag, fint_tau_c, want_tau, kept ? "unclamped" : "grid");
          end
        end
        if (kind == K_INTERP && ref_pos == POS_INTERP && ref_tap_cap != 0) begin
          if (ref_whole) whole_grids++;
          else broken_grids++;
          if (ref_whole && !tags_in_row(ref_delay[0])) whole_across_gaps++;
          if (!ref_whole && stored_in_row(ref_delay[0])) broken_in_row++;
        end
        if (kind == K_INTERP && ref_pos == POS_INTERP) begin
          shadow_checks++;
          if (tap_cap_out != ref_tap_cap || iter_cap_out != ref_iter_cap ||
              est_mode_out != ref_est_mode || tap_thresh_out != ref_tap_thresh ||
              dd_active_out != (ref_dd && ref_tap_cap != 0)) begin
            $fatal(
                1,
                "shadow copy mismatch for output tag %0d: cap %0d/%0d iter %0d/%0d mode %0d/%0d dd %0d/%0d",
                out_desc.tag, tap_cap_out, ref_tap_cap, iter_cap_out, ref_iter_cap, est_mode_out,
                ref_est_mode, dd_active_out, ref_dd);
          end
        end
        if (kind == K_EQ_OUT) begin
          if (ref_delay.size() != DELAY_SLOTS)
            $fatal(1, "output with a data delay of %0d", ref_delay.size());
          if (out_desc !== ref_delay[0]) begin
            $fatal(1, "output tag %0d, expected the oldest symbol %0d", out_desc.tag,
                   ref_delay[0].tag);
          end
        end
        step_kind = kind;
        step_mask = mask;
        step_pending = 1;
        outstanding = $countones(
            {
              fft_start,
              meas_start,
              ext_start,
              tint_start,
              fint_start,
              tap_start,
              dd_start,
              eq_start,
              write_start,
              read_start
            }
        );
      end

      // A stop or flush seen last cycle discards now, after an output in flight
      if (discard_due && !(step_pending && step_kind == K_EQ_OUT)) begin
        ref_discard();
        discard_due = 0;
        discards_seen++;
      end
      if (!stopped && (flush || !enable)) discard_due = 1;

      quiet_cycles = step_pending ? 0 : quiet_cycles + 1;
    end
  end

  // Stop and flush helpers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_outputs(int count);
    int target = outputs + count;
    while (outputs < target) @(posedge clk);
  endtask

  task automatic finish_discard();
    // Both requests end once every unit has been idle for a few cycles
    wait_cycles(6);
    while (quiet_cycles < 4) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic do_flush();
    windows_paused = 1;
    @(posedge clk);
    flush <= 1'b1;
    flush_requested = 1;
    request_cycle = cycle;
    expect_abort = 1;
    abort_seen = 0;
    @(posedge clk);
    flush <= 1'b0;
    wait_cycles(4);
    flush_requested = 0;
    expect_abort = 0;
    if (abort_seen > 1) $fatal(1, "%0d capture aborts for one flush", abort_seen);
    windows_paused = 0;
    flushes++;
  endtask

  task automatic do_stop(int max_cycles);
    int waited = 0;
    enable <= 1'b0;
    stop_requested = 1;
    request_cycle  = cycle;
    expect_abort   = 1;
    abort_seen     = 0;
    while (!stopped) begin
      @(posedge clk);
      waited++;
      if (waited > max_cycles) $fatal(1, "no stop within %0d cycles", max_cycles);
    end
    busy_at_stop = step_pending;
    finish_discard();
    stop_requested = 0;
    expect_abort   = 0;
    if (abort_seen > 1) $fatal(1, "%0d capture aborts for one stop", abort_seen);
  endtask

  task automatic do_start();
    enable <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (stopped) $fatal(1, "STOPPED did not fall after enable");
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int b = 0; b < NB; b++) begin
      fft_unit[b] = new($sformatf("fft%0d", b), 5, 30);
      meas_unit[b] = new($sformatf("meas%0d", b), 3, 20);
      ext_unit[b] = new($sformatf("ext%0d", b), 3, 25);
      tint_unit[b] = new($sformatf("tint%0d", b), 2, 15);
      write_unit[b] = new($sformatf("write%0d", b), 2, 30);
      read_unit[b] = new($sformatf("read%0d", b), 2, 30);
      fint_unit[b] = new($sformatf("fint%0d", b), 2, 20);
      tap_unit[b] = new($sformatf("tapest%0d", b), 2, 40);
      dd_unit[b] = new($sformatf("dd%0d", b), 2, 15);
    end
    eq_unit = new("eq", 3, 30);

    receiver_mode = MODE_8K;
    mode_checks = 0;
    responses_checked = 0;
    signal_on = 1;
    windows_paused = 0;
    window_gap_min = 350;
    window_gap_max = 650;
    slip_rate = 20;
    skip_rate = 30;
    frame_mode = 0;
    taps_zero_rate = 3;
    keep_skip_left = 6;
    stop_requested = 0;
    flush_requested = 0;
    expect_abort = 0;
    raw_tag = 0;
    tag_adjust = 0;
    loops_epoch = '0;
    loops_last_tag = '0;
    loops_kept_any = 1'b0;
    whole_grids = 0;
    broken_grids = 0;
    held_symbols = 0;
    held_partial = 0;
    tag_adjust_seen = 0;
    cycle = 0;
    ref_occ_peak = 0;
    discard_due = 0;
    step_kind = K_NONE;
    ref_tap_cap = '0;
    ref_iter_cap = '0;
    ref_est_mode = EST_2D;
    ref_tap_thresh = '0;
    ref_dd = 0;
    enable = 1'b0;
    flush = 1'b0;
    occ_clear = 1'b0;
    tau_c_in = 14'sd300;
    tau_c_1d_in = 14'sd16;
    est_mode_in = EST_2D;
    dd_enable_in = 1'b1;
    constellation_in = CONST_64QAM;
    tap_cap_in = 6'd32;
    iter_cap_in = 6'd48;
    search_win_in = '0;
    tap_thresh_in = '0;
    lse_thresh_in = '0;
    dd_ctrl_in = '0;

    // Reset, enable in the first cycle after it
    rst_n = 1'b0;
    wait_cycles(5);
    if (!stopped) $fatal(1, "STOPPED low in reset");
    rst_n  <= 1'b1;
    enable <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (stopped) $fatal(1, "STOPPED did not fall after enable");

    // Steady traffic with shadow changes, long outputs force drops
    $display("[%0d] %s", cycle, "steady traffic");
    for (int i = 0; i < 160; i++) begin
      wait_outputs(1);
      shuffle_shadow();
      move_centre();
      eq_unit.set_latency(3, ($urandom_range(5, 0) == 0) ? 900 : 30);
    end
    eq_unit.set_latency(3, 30);
    occ_clear <= 1'b1;
    @(posedge clk);
    occ_clear <= 1'b0;

    // Lock loss flush in the middle of a symbol, then during a long tap job
    // so that windows arrive while it drains, then frames with sync
    $display("[%0d] %s", cycle, "flush");
    wait_cycles($urandom_range(400, 50));
    do_flush();
    wait_outputs(10);
    tap_cap_in <= 6'd32;
    tap_unit[1].set_latency(3000, 3000);
    while (!tap_unit[1].busy) @(posedge clk);
    do_flush();
    tap_unit[1].set_latency(2, 40);
    finish_discard();
    frame_mode = 1;
    keep_skip_left = 4;
    for (int i = 0; i < 150; i++) begin
      wait_outputs(1);
      if ($urandom_range(3, 0) == 0) shuffle_shadow();
      move_centre();
    end

    // Stop with a symbol on the output
    $display("[%0d] %s", cycle, "stop with output");
    // A capture is open too, so its abort comes long before the discard
    eq_unit.set_latency(200, 400);
    while (!eq_unit.busy || !eq_final || eq_unit.remaining < 20 || !ref_capturing || cap_left[0] < 20 ||
           cap_left[1] < 20) begin
      @(posedge clk);
    end
    do_stop(1000);
    if (abort_seen != 1) $fatal(1, "open window not abandoned once at the stop during an output");
    stop_present_checks++;
    eq_unit.set_latency(3, 30);
    do_start();
    wait_outputs(20);

    // Stop with the signal gone and a window open
    $display("[%0d] %s", cycle, "stop without signal");
    signal_on = 0;
    while (any_busy() || !ref_capturing) begin
      @(posedge clk);
      if (!ref_capturing && !any_busy() && quiet_cycles > 3000) begin
        signal_on = 1;
        wait_cycles(5);
        signal_on = 0;
      end
    end
    wait_cycles(100);
    abort_seen = 0;
    do_stop(4);
    if (abort_seen != 1) $fatal(1, "open window not abandoned at the stop");
    stop_absent_checks++;
    signal_on = 1;
    do_start();
    wait_outputs(20);

    // Stop while a long job that is not an output runs
    $display("[%0d] %s", cycle, "stop in a job");
    frame_mode = 0;
    tap_cap_in <= 6'd32;
    tap_unit[0].set_latency(2000, 2000);
    while (!tap_unit[0].busy) @(posedge clk);
    do_stop(4);
    if (!busy_at_stop) $fatal(1, "tap job not in flight at the stop");
    stop_job_checks++;
    tap_unit[0].set_latency(2, 40);
    do_start();
    wait_outputs(20);

    // Mode change while stopped. The first window of the new mode must be
    // captured at its own length, or the windows during it are dropped.
    $display("[%0d] %s", cycle, "mode change");
    do_stop(5000);
    receiver_mode  = MODE_2K;
    window_gap_min = 90;
    window_gap_max = 170;
    do_start();
    wait_outputs(20);
    do_stop(5000);
    receiver_mode  = MODE_8K;
    window_gap_min = 350;
    window_gap_max = 650;
    do_start();
    wait_outputs(20);

    // Reset in the middle of a symbol
    $display("[%0d] %s", cycle, "reset");
    while (!(tap_unit[0].busy || fft_unit[0].busy)) @(posedge clk);
    rst_n <= 1'b0;
    stop_requested = 1;
    wait_cycles(3);
    ref_discard();
    stop_requested = 0;
    rst_n <= 1'b1;
    resets_mid++;
    @(posedge clk);
    @(posedge clk);
    if (stopped) $fatal(1, "STOPPED did not fall after reset with enable high");
    keep_skip_left = 5;
    ref_occ_peak   = 0;
    wait_outputs(60);

    // Closing stop
    $display("[%0d] %s", cycle, "closing stop");
    do_stop(5000);

    $display("seq: %0d windows ignored while a discarded job drained", ignored_windows);
    $display("seq: %0d windows, %0d granted, %0d dropped, %0d kept, %0d measurement-only", windows,
             grants, drops, kept, measured_only);
    $display("seq: %0d one-dimensional tap-value steps", values_1d_steps);
    if (values_1d_steps == 0) $fatal(1, "no one-dimensional tap-value step was run");
    $display("seq: %0d output symbols on the tap path with a whole grid, %0d without",
             whole_grids, broken_grids);
    if (whole_grids == 0 || broken_grids == 0)
      $fatal(1, "output symbols with and without a whole grid not both reached");
    $display("seq: %0d whole grids across dropped windows, %0d not whole with four stored in a row",
             whole_across_gaps, broken_in_row);
    if (whole_across_gaps == 0 || broken_in_row == 0)
      $fatal(1, "the phase rule of whole grids was not reached both ways");
    $display("seq: %0d of them estimated from a held list, %0d on some branches only",
             held_symbols, held_partial);
    $display("seq: %0d searches with taps fell back", fallbacks);
    if (fallbacks == 0) $fatal(1, "no search fell back");
    if (held_symbols == 0 || held_symbols == broken_grids || (NB > 1 && held_partial == 0))
      $fatal(1, "symbols without a whole grid not covered with and without a held list");
    $display("seq: %0d outputs, %0d discarded, %0d slips, %0d shadow checks, peak occupancy %0d",
             outputs, discarded, slips, shadow_checks, max_occ);
    $display(
        "seq: stops %0d with output, %0d without signal, %0d in a job; %0d flushes, %0d resets",
        stop_present_checks, stop_absent_checks, stop_job_checks, flushes, resets_mid);
    $display("seq: %0d capture modes checked, %0d client responses routed", mode_checks,
             responses_checked);
    $display("seq: %0d estimate exponents checked at equalizer starts", exp_checks);
    $display(
        "seq: %0d job centres checked, %0d unclamped in one dimension and %0d in two, %0d copies changed mid-frame",
        centre_checks, centre_1d_checks, centre_2d_checks, centre_mid_frame);
    $display("seq: %0d alias trials (%0d one-dimensional), %0d results compared, %0d moved the list, %0d cycles of values steps held by the check (%0d one-dimensional)",
             trials, trials_1d, trial_results, trial_wins, pending_waits, pending_waits_1d);
    if (trials == 0 || trials_1d == 0 || trial_wins == 0 || trial_wins == trial_results ||
        pending_waits == 0 || pending_waits_1d == 0 ||
        want_results.size() != seen_results.size())
      $fatal(1, "alias trial not covered or results left over (%0d expected, %0d seen)",
             want_results.size(), seen_results.size());
    if (ignored_windows == 0 || drops == 0 || outputs < 300 || slips == 0 || shadow_checks < 100 ||
        responses_checked < 1000 || exp_checks < 300 || centre_1d_checks < 50 ||
        centre_2d_checks < 50 || centre_mid_frame < 50) begin
      $fatal(1, "test did not reach its coverage goals");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Vyborg-OFDM DVB-T inner demodulator
//
// Per branch the input passes the resampler and derotator into the sample
// buffer of that branch's transform engine, and vb_seq then runs every
// symbol's job list on all branches in lockstep. The loops close timing,
// carrier and sampling offset over the shared guard correlator and the pilot
// metrics, and vb_eq combines the branches into one output stream.
module vb_top
  import vb_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Input samples, all branches accepted together
    input  logic [NUM_BRANCHES-1:0]       i_s_axis_tvalid,
    output logic [NUM_BRANCHES-1:0]       o_s_axis_tready,
    input  logic [NUM_BRANCHES-1:0][31:0] i_s_axis_tdata,

    // Output carriers
    output logic        o_m_axis_tvalid,
    input  logic        i_m_axis_tready,
    output logic [31:0] o_m_axis_tdata,
    output logic [31:0] o_m_axis_tuser,
    output logic        o_m_axis_tlast,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Status
    output logic       o_lock,
    output logic       o_mode,
    output logic [1:0] o_guard,
    output logic       o_irq
);

  localparam int SLOT_CYCLES = 4;
  localparam int SLOT_CNT_W = $clog2(2 * SLOT_CYCLES);
  localparam int SIGN_PORTS = NUM_BRANCHES + 1;

  // Reset copy of each unit
  localparam int RESET_REGS = 0;
  localparam int RESET_GISYNC = 1;
  localparam int RESET_LOOPS = 2;
  localparam int RESET_SEQ = 3;
  localparam int RESET_DD = 4;
  localparam int RESET_EQ = 5;
  localparam int RESET_BRANCH = 6;
  localparam int RESET_INGRESS = 0;
  localparam int RESET_FFT = 1;
  localparam int RESET_PILOT = 2;
  localparam int RESET_TINT = 3;
  localparam int RESET_FINT = 4;
  localparam int RESET_TAPEST = 5;
  localparam int RESET_PILOT_LS = 6;
  localparam int RESET_PER_BRANCH = 7;
  localparam int RESET_UNITS = RESET_BRANCH + RESET_PER_BRANCH * NUM_BRANCHES;

  logic [RESET_UNITS-1:0] unit_rst_n;
  logic                   glue_rst_n;
  logic                   reset_settled;
  logic                   ports_open;

  // Reset distribution
  vb_reset_pipe #(
      .UNITS(RESET_UNITS)
  ) u_reset_pipe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_unit_rst_n(unit_rst_n),
      .o_glue_rst_n(glue_rst_n),
      .o_settled   (reset_settled),
      .o_open      (ports_open)
  );

  // Front-end slot
  logic [  SLOT_CNT_W-1:0] slot_r;
  logic                    slot_open;
  logic                    accept;
  logic [NUM_BRANCHES-1:0] ingress_extra;

  // An input that gave two resampled outputs closes the next slot, so the
  // units behind the resampler never see more than one sample per slot on
  // average, whatever the input rate and the sampling offset. The flag comes
  // three cycles after the input, while the counter still reads one.
  always_ff @(posedge i_clk) begin
    if (!glue_rst_n) begin
      slot_r <= '0;
    end else if (slot_open) begin
      slot_r <= SLOT_CNT_W'(SLOT_CYCLES - 1);
    end else if (ingress_extra[0]) begin
      slot_r <= slot_r - 1'b1 + SLOT_CNT_W'(SLOT_CYCLES);
    end else if (slot_r != '0) begin
      slot_r <= slot_r - 1'b1;
    end
  end

  // The slot waits for every branch, so a transfer never opens a new slot early
  assign slot_open = ports_open && (slot_r == '0) && (&i_s_axis_tvalid);
  assign accept = slot_open;
  assign o_s_axis_tready = {NUM_BRANCHES{slot_open}};

  // Registers
  logic cfg_enable;
  logic cfg_force_mode;
  fft_mode_e cfg_mode;
  logic cfg_force_guard;
  guard_e cfg_guard;
  est_mode_e cfg_est_mode;
  logic cfg_dd_enable;
  constellation_e cfg_constellation;
  logic [TAP_W-1:0] cfg_tap_cap;
  logic [ITER_W-1:0] cfg_iter_cap;
  logic [13:0] cfg_search_win;
  logic [15:0] cfg_thresh_start;
  logic [15:0] cfg_thresh_fall;
  logic [31:0] cfg_lse_thresh;
  logic [31:0] cfg_dd_tap_thresh;
  logic [31:0] cfg_dd_lse_thresh;
  logic [15:0] cfg_fallback_level;
  logic [15:0] cfg_dd_fallback_level;
  logic [REL_W-1:0] cfg_rel_min;
  logic [3:0] cfg_sweeps;
  logic [3:0] cfg_cfo_range;
  logic [7:0] cfg_meas_symbols;
  logic [15:0] cfg_lock_thresh;
  logic [3:0] cfg_lock_vote;
  logic [7:0] cfg_lock_symbols;
  logic [7:0] cfg_loss_symbols;
  logic [4:0] cfg_cfo_kp;
  logic [4:0] cfg_cfo_ki;
  logic [4:0] cfg_sfo_kp;
  logic [4:0] cfg_sfo_ki;
  logic [11:0] cfg_margin;
  logic [11:0] cfg_backoff;
  logic signed [5:0] cfg_ref_scale;
  logic [15:0] cfg_tps_sync;
  logic [CP_COUNT_W-1:0] cfg_cp_count;
  logic [TPS_COUNT_W-1:0] cfg_tps_count;
  logic [3:0] cfg_avg_shift;

  logic [CP_MAX-1:0][CARRIER_W-1:0] cp_table;
  logic [TPS_MAX-1:0][CARRIER_W-1:0] tps_table;
  logic [SIGN_ADDR_W-1:0] sign_addr[SIGN_PORTS];
  logic [31:0] sign_word[SIGN_PORTS];
  logic [5:0] coef_row_addr[NUM_BRANCHES];
  logic [4*COEF_W-1:0] coef_row[NUM_BRANCHES];
  logic [TBL_KERNEL_WORDS-1:0][MANT_W-1:0] kernel;
  logic [TBL_GAIN_WORDS-1:0][TBL_GAIN_W-1:0] gain;
  logic [NUM_BRANCHES-1:0] snap_req;
  logic [NUM_BRANCHES-1:0] snap_wr;
  logic [NUM_BRANCHES-1:0][vb_regs_pkg::SNAP_INDEX_W-1:0] snap_index;
  logic [NUM_BRANCHES-1:0][vb_regs_pkg::SNAP_DELAY_W-1:0] snap_delay;
  cplx18_t [NUM_BRANCHES-1:0] snap_value;
  logic [NUM_BRANCHES-1:0] snap_done;
  logic [NUM_BRANCHES-1:0][TAP_W-1:0] snap_count;
  logic [NUM_BRANCHES-1:0][EXP_W-1:0] snap_exp;
  logic [NUM_BRANCHES-1:0] search_done;
  logic [NUM_BRANCHES-1:0] search_grid;
  logic [NUM_BRANCHES-1:0][ITER_W-1:0] search_iterations;
  logic [NUM_BRANCHES-1:0] search_fallback;
  logic regs_penable;
  logic [APB_DATA_W-1:0] regs_prdata;
  logic regs_pready;
  logic regs_pslverr;
  logic regs_irq;

  // Front end
  logic [NUM_BRANCHES-1:0] ingress_valid;
  cplx12_t ingress_sample[NUM_BRANCHES];

  logic det_valid;
  fft_mode_e det_mode;
  guard_e det_guard;
  logic sym_start;
  logic signed [15:0] frac_cfo;
  /* verilator lint_off UNUSEDSIGNAL */
  // The loops judge lock from pilot quality, not from the guard correlation
  logic [7:0] gisync_quality;
  /* verilator lint_on UNUSEDSIGNAL */

  // Loops
  logic gisync_restart;
  logic win_start;
  sym_desc_t win_desc;
  logic meas_ack;
  logic meas_keep;
  sym_desc_t loops_meas_desc;
  logic flush;
  logic signed [PHASE_W-1:0] loops_cfo;
  logic signed [31:0] loops_sfo;
  logic signed [13:0] loops_tau_c;
  logic signed [13:0] loops_tau_c_1d;
  logic [15:0] loops_cpe;
  logic [RAMP_W-1:0] loops_ramp;
  logic loops_lock;
  fft_mode_e loops_mode;
  guard_e loops_guard;
  logic loops_mode_valid;
  logic loops_frame_sync;
  vb_loops_pkg::acq_state_e acq_state;
  logic [NUM_BRANCHES-1:0] branch_ok;
  logic [SYM_IN_FRAME_W-1:0] frame_index;
  logic [FRAME_CNT_W-1:0] frame_count;
  logic [FFT_LOG2_MAX-1:0] win_offset;
  logic lock_loss;
  logic slip;
  logic tps_frame_valid;
  logic [TPS_MAX-1:0] tps_bits;
  logic [TPS_MAX-1:0] tps_mask;

  // Pilot metrics
  logic [NUM_BRANCHES-1:0][SP_PHASES-1:0][31:0] phase_energy;
  coherent_t [NUM_BRANCHES-1:0][SP_PHASES-1:0] coherent;
  logic [NUM_BRANCHES-1:0][16:0][31:0] cfo_metric;
  corr_t [NUM_BRANCHES-1:0] cpe_corr;
  corr_t [NUM_BRANCHES-1:0] slope_corr;
  logic [NUM_BRANCHES-1:0][31:0] tps_metric;
  logic [NUM_BRANCHES-1:0][METRIC_W-1:0] pilot_quality;
  logic [NUM_BRANCHES-1:0][METRIC_W-1:0] pilot_power;
  logic [NUM_BRANCHES-1:0][CP_COUNT_W-1:0] pilot_votes;
  logic [NUM_BRANCHES-1:0][CP_COUNT_W-1:0] pilot_count;
  logic [NUM_BRANCHES-1:0][15:0] sat_count;
  logic [15:0] sat_total;

  // Sequencer
  logic stopped;
  est_mode_e est_mode;
  logic dd_active;
  constellation_e constellation;
  logic [TAP_W-1:0] tap_cap;
  logic tapest_clear;
  logic [ITER_W-1:0] iter_cap;
  logic [13:0] search_win;
  logic [31:0] tap_thresh;
  logic [31:0] lse_thresh;
  logic [31:0] dd_tap_thresh;
  logic [31:0] dd_lse_thresh;
  vb_seq_pkg::tap_op_e tapest_op;
  logic tapest_values_1d;
  logic [3:0] values_sweeps;
  logic tapest_trial;
  logic alias_pending;
  logic alias_armed;
  logic [vb_loops_pkg::ALIAS_FROM_W-1:0] alias_from;
  logic alias_done;
  logic alias_wins;
  est_mode_e grid_est_mode;
  tm_rsp_t [NUM_BRANCHES-1:0] tapest_tm_rsp;
  /* verilator lint_off UNUSEDSIGNAL */
  // The decision-directed unit only writes, and the sweep count of DD_CTRL
  // serves the one-dimensional refinement
  logic [11:0] dd_ctrl;
  tm_rsp_t [NUM_BRANCHES-1:0] dd_tm_rsp;
  logic [23:0] occ_peak;
  logic dd_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cap_start;
  logic cap_half;
  logic cap_abort;
  logic [NUM_BRANCHES-1:0] cap_done;
  logic drop;
  logic meas_valid;
  sym_desc_t seq_meas_desc;
  logic signed [13:0] fint_tau_c;
  logic signed [13:0] seq_tau_c_1d;
  logic [NUM_BRANCHES-1:0] fft_start;
  logic fft_inverse;
  fft_mode_e fft_mode;
  logic fft_src_sample;
  logic fft_src_half;
  logic [NUM_BRANCHES-1:0] fft_src_set;
  logic [NUM_BRANCHES-1:0] fft_done;
  logic [NUM_BRANCHES-1:0] fft_result_set;
  logic [NUM_BRANCHES-1:0][EXP_W-1:0] fft_exp;
  logic [NUM_BRANCHES-1:0][EST_EXP_W-1:0] est_exp;
  tm_req_t [NUM_BRANCHES-1:0] pilot_tm_req;
  tm_req_t [NUM_BRANCHES-1:0] fint_tm_req;
  tm_req_t [NUM_BRANCHES-1:0] tapest_tm_req;
  tm_req_t [NUM_BRANCHES-1:0] dd_tm_req;
  tm_req_t [NUM_BRANCHES-1:0] eq_tm_req;
  tm_req_t [NUM_BRANCHES-1:0] fft_tm_req;
  tm_rsp_t [NUM_BRANCHES-1:0] fft_tm_rsp;
  tm_rsp_t [NUM_BRANCHES-1:0] pilot_tm_rsp;
  tm_rsp_t [NUM_BRANCHES-1:0] eq_tm_rsp;
  logic [NUM_BRANCHES-1:0] tm_rd_set;
  logic [NUM_BRANCHES-1:0] tm_wr_set;
  logic [NUM_BRANCHES-1:0] pilot_meas_start;
  logic [NUM_BRANCHES-1:0] pilot_meas_done;
  logic [NUM_BRANCHES-1:0] pilot_ext_start;
  logic pilot_ext_data;
  logic [NUM_BRANCHES-1:0] pilot_ext_done;
  logic [NUM_BRANCHES-1:0] tint_store_start;
  logic [NUM_BRANCHES-1:0] tint_store_idle;
  logic [NUM_BRANCHES-1:0] tint_interp_start;
  logic [NUM_BRANCHES-1:0] tint_interp_done;
  logic [NUM_BRANCHES-1:0] tint_write_start;
  logic [NUM_BRANCHES-1:0] tint_write_done;
  logic [NUM_BRANCHES-1:0] tint_read_start;
  logic [NUM_BRANCHES-1:0] tint_read_done;
  logic [1:0] tint_wr_slot;
  logic [1:0] tint_rd_slot;
  logic [NUM_BRANCHES-1:0] fint_start;
  logic [NUM_BRANCHES-1:0] fint_done;
  logic [NUM_BRANCHES-1:0] tapest_start;
  logic [NUM_BRANCHES-1:0] tapest_done;
  logic [NUM_BRANCHES-1:0] tap_commit;
  logic [NUM_BRANCHES-1:0][FFT_LOG2_MAX-1:0] tap_commit_delay;
  logic [NUM_BRANCHES-1:0][TAP_W-1:0] tapest_taps;
  logic [NUM_BRANCHES-1:0][TAP_W-1:0] tapest_count;
  logic [NUM_BRANCHES-1:0] dd_start;
  logic [NUM_BRANCHES-1:0] dd_done;
  logic [NUM_BRANCHES-1:0] eq_port_busy;
  logic eq_start;
  logic eq_final;
  logic eq_trial;
  logic [vb_seq_pkg::DEC_ERR_W-1:0] eq_dec_err;
  logic eq_done;
  sym_desc_t cur_desc;
  sym_desc_t out_desc;
  logic out_symbol;
  logic occ_valid;
  logic [23:0] occ_last;

  // Data path between units
  logic [NUM_BRANCHES-1:0] tint_rd_valid;
  logic [NUM_BRANCHES-1:0] eq_rd_ready;
  cplx18_t [NUM_BRANCHES-1:0] tint_rd_data;
  logic eq_tvalid;
  logic eq_m_tready;
  logic eq_tlast;
  /* verilator lint_off UNUSEDSIGNAL */
  // Job state of the equalizer is tracked by vb_seq from its done
  logic eq_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dec_valid;
  logic dec_ready;
  out_carrier_t dec_data;
  logic [CARRIER_W-1:0] dec_carrier;
  carrier_kind_e dec_kind;
  logic dec_last;
  cplx18_t [NUM_BRANCHES-1:0] dec_y;
  cplx18_t [NUM_BRANCHES-1:0] dec_h;
  logic [15:0] mer;
  logic [TAG_W-1:0] mer_tag;
  logic mer_valid;

  // Register file
  vb_regs #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RESET_REGS]),
      .i_bus_open         (ports_open),
      .i_psel             (i_psel),
      .i_penable          (regs_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_prdata           (regs_prdata),
      .o_pready           (regs_pready),
      .o_pslverr          (regs_pslverr),
      .o_cfg_enable       (cfg_enable),
      .o_cfg_force_mode   (cfg_force_mode),
      .o_cfg_mode         (cfg_mode),
      .o_cfg_force_guard  (cfg_force_guard),
      .o_cfg_guard        (cfg_guard),
      .o_cfg_est_mode     (cfg_est_mode),
      .o_cfg_dd_enable    (cfg_dd_enable),
      .o_cfg_constellation(cfg_constellation),
      .o_cfg_tap_cap      (cfg_tap_cap),
      .o_cfg_iter_cap     (cfg_iter_cap),
      .o_cfg_search_win   (cfg_search_win),
      .o_cfg_thresh_start (cfg_thresh_start),
      .o_cfg_thresh_fall  (cfg_thresh_fall),
      .o_cfg_lse_thresh   (cfg_lse_thresh),
      .o_cfg_dd_tap_thresh(cfg_dd_tap_thresh),
      .o_cfg_dd_lse_thresh(cfg_dd_lse_thresh),
      .o_cfg_fallback_level(cfg_fallback_level),
      .o_cfg_dd_fallback_level(cfg_dd_fallback_level),
      .o_cfg_rel_min      (cfg_rel_min),
      .o_cfg_sweeps       (cfg_sweeps),
      .o_cfg_cfo_range    (cfg_cfo_range),
      .o_cfg_meas_symbols (cfg_meas_symbols),
      .o_cfg_lock_thresh  (cfg_lock_thresh),
      .o_cfg_lock_vote    (cfg_lock_vote),
      .o_cfg_lock_symbols (cfg_lock_symbols),
      .o_cfg_loss_symbols (cfg_loss_symbols),
      .o_cfg_cfo_kp       (cfg_cfo_kp),
      .o_cfg_cfo_ki       (cfg_cfo_ki),
      .o_cfg_sfo_kp       (cfg_sfo_kp),
      .o_cfg_sfo_ki       (cfg_sfo_ki),
      .o_cfg_margin       (cfg_margin),
      .o_cfg_backoff      (cfg_backoff),
      .o_cfg_ref_scale    (cfg_ref_scale),
      .o_cfg_tps_sync     (cfg_tps_sync),
      .o_cfg_cp_count     (cfg_cp_count),
      .o_cfg_tps_count    (cfg_tps_count),
      .o_cfg_avg_shift    (cfg_avg_shift),
      .i_stopped          (stopped),
      .i_lock             (loops_lock),
      .i_mode             (loops_mode),
      .i_guard            (loops_guard),
      .i_mode_valid       (loops_mode_valid),
      .i_frame_sync       (loops_frame_sync),
      .i_est_mode_active  (est_mode),
      .i_dd_active        (dd_active),
      .i_acq_state        (acq_state),
      .i_branch_ok        (branch_ok),
      .i_sym_in_frame     (frame_index),
      .i_frame_cnt        (frame_count),
      .i_mer              (mer),
      .i_mer_tag          (mer_tag),
      .i_mer_valid        (mer_valid),
      .i_occ_last         (occ_last),
      .i_occ_valid        (occ_valid),
      .i_cfo              (loops_cfo),
      .i_sfo              (loops_sfo),
      .i_window           (win_offset),
      .i_tau_c            (loops_tau_c),
      .i_evt_lock_loss    (lock_loss),
      .i_evt_drop         (drop),
      .i_evt_slip         (slip),
      .i_evt_sat          (|pilot_ext_done),
      .i_sat_count        (sat_total),
      .i_evt_symbol_out   (out_symbol),
      .i_evt_alias_done   (alias_done),
      .i_evt_alias_wins   (alias_wins),
      .i_tps_valid        (tps_frame_valid),
      .i_tps_bits         (tps_bits),
      .i_tps_mask         (tps_mask),
      .o_irq              (regs_irq),
      .o_cp_table         (cp_table),
      .o_tps_table        (tps_table),
      .i_sign_addr        (sign_addr),
      .o_sign_word        (sign_word),
      .i_coef_row_addr    (coef_row_addr),
      .o_coef_row         (coef_row),
      .o_kernel           (kernel),
      .o_gain             (gain),
      .i_snap_wr          (snap_wr),
      .i_snap_index       (snap_index),
      .i_snap_delay       (snap_delay),
      .i_snap_value       (snap_value),
      .i_snap_count       (snap_count),
      .i_snap_exp         (snap_exp),
      .i_tap_cap_active   (tap_cap),
      .i_search_done      (search_done),
      .i_search_grid      (search_grid),
      .i_search_taps      (tapest_taps),
      .i_search_iterations(search_iterations),
      .i_search_fallback  (search_fallback),
      .i_snap_tag         (out_desc.tag),
      .i_snap_done        (snap_done),
      .o_snap_req         (snap_req)
  );

  // APB gates. Only the enable is held back, so that vb_regs still takes the
  // position checks from the write data of a held access and serves it once
  // the ports open.
  assign regs_penable = ports_open && i_penable;
  assign o_pready = ports_open && regs_pready;
  assign o_pslverr = reset_settled && regs_pslverr;
  assign o_prdata = reset_settled ? regs_prdata : '0;
  assign o_irq = reset_settled && regs_irq;

  // Frame position of the last measured symbol, zero without frame sync
  assign frame_index = loops_frame_sync ? loops_meas_desc.sym_in_frame : '0;
  assign frame_count = loops_frame_sync ? loops_meas_desc.frame_cnt : '0;

  // Saturations of all branches, reported with the extraction done
  always_comb begin
    sat_total = '0;
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      if (pilot_ext_done[branch]) begin
        sat_total = sat_total + sat_count[branch];
      end
    end
  end

  // Guard correlator
  vb_gisync #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_gisync (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[RESET_GISYNC]),
      .i_valid      (ingress_valid[0]),
      .i_sample     (ingress_sample),
      .i_force_mode (cfg_force_mode),
      .i_mode       (cfg_mode),
      .i_force_guard(cfg_force_guard),
      .i_guard      (cfg_guard),
      .i_backoff    (cfg_backoff),
      .i_restart    (gisync_restart),
      .o_det_valid  (det_valid),
      .o_mode       (det_mode),
      .o_guard      (det_guard),
      .o_sym_start  (sym_start),
      .o_frac_cfo   (frac_cfo),
      .o_quality    (gisync_quality)
  );

  // Acquisition and tracking
  vb_loops #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_loops (
      .i_clk            (i_clk),
      .i_rst_n          (unit_rst_n[RESET_LOOPS]),
      .i_run            (!stopped),
      .i_valid          (ingress_valid[0]),
      .i_det_valid      (det_valid),
      .i_det_mode       (det_mode),
      .i_det_guard      (det_guard),
      .i_sym_start      (sym_start),
      .i_frac_cfo       (frac_cfo),
      .o_gisync_restart (gisync_restart),
      .o_win_start      (win_start),
      .o_win_desc       (win_desc),
      .i_meas_valid     (meas_valid),
      .i_meas_desc      (seq_meas_desc),
      .o_meas_ack       (meas_ack),
      .o_meas_keep      (meas_keep),
      .o_meas_desc      (loops_meas_desc),
      .o_flush          (flush),
      .i_phase_energy   (phase_energy),
      .i_coherent       (coherent),
      .i_cfo_metric     (cfo_metric),
      .i_cpe_corr       (cpe_corr),
      .i_slope_corr     (slope_corr),
      .i_tps_metric     (tps_metric),
      .i_pilot_quality  (pilot_quality),
      .i_pilot_power    (pilot_power),
      .i_pilot_votes    (pilot_votes),
      .i_pilot_count    (pilot_count),
      .i_cfo_range      (cfg_cfo_range),
      .i_meas_symbols   (cfg_meas_symbols),
      .i_lock_thresh    (cfg_lock_thresh),
      .i_lock_vote      (cfg_lock_vote),
      .i_lock_symbols   (cfg_lock_symbols),
      .i_loss_symbols   (cfg_loss_symbols),
      .i_cfo_kp_shift   (cfg_cfo_kp),
      .i_cfo_ki_shift   (cfg_cfo_ki),
      .i_sfo_kp_shift   (cfg_sfo_kp),
      .i_sfo_ki_shift   (cfg_sfo_ki),
      .i_backoff        (cfg_backoff),
      .i_margin         (cfg_margin),
      .i_tps_sync       (cfg_tps_sync),
      .i_taps_on        (tap_cap != '0),
      .i_taps_next      (cfg_tap_cap != '0),
      .i_search_start   (tapest_start),
      .i_search_grid    (tapest_op == vb_seq_pkg::TAP_OP_SEARCH_GRID),
      .i_search_done    (tapest_done),
      .i_search_desc    (out_desc),
      .i_search_tau_c   (fint_tau_c),
      .i_commit         (tap_commit),
      .i_commit_delay   (tap_commit_delay),
      .o_alias_pending  (alias_pending),
      .o_alias_armed    (alias_armed),
      .o_alias_from     (alias_from),
      .i_alias_done     (alias_done),
      .i_alias_wins     (alias_wins),
      .o_cfo            (loops_cfo),
      .o_sfo            (loops_sfo),
      .o_tau_c          (loops_tau_c),
      .o_tau_c_1d       (loops_tau_c_1d),
      .o_cpe            (loops_cpe),
      .o_ramp           (loops_ramp),
      .o_lock           (loops_lock),
      .o_mode           (loops_mode),
      .o_guard          (loops_guard),
      .o_mode_valid     (loops_mode_valid),
      .o_frame_sync     (loops_frame_sync),
      .o_acq_state      (acq_state),
      .o_branch_ok      (branch_ok),
      .o_win_offset     (win_offset),
      .o_lock_loss      (lock_loss),
      .o_slip           (slip),
      .o_tps_frame_valid(tps_frame_valid),
      .o_tps_bits       (tps_bits),
      .o_tps_mask       (tps_mask)
  );

  // Status at its reset value until the units have taken the reset
  assign o_lock  = reset_settled && loops_lock;
  assign o_mode  = reset_settled ? loops_mode : MODE_2K;
  assign o_guard = reset_settled ? loops_guard : GUARD_1_32;

  // Symbol sequencer
  vb_seq #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_seq (
      .i_clk              (i_clk),
      .i_rst_n            (unit_rst_n[RESET_SEQ]),
      .i_enable           (cfg_enable),
      .o_stopped          (stopped),
      .i_flush            (flush),
      .i_est_mode         (cfg_est_mode),
      .i_dd_enable        (cfg_dd_enable),
      .i_constellation    (cfg_constellation),
      .i_tap_cap          (cfg_tap_cap),
      .i_iter_cap         (cfg_iter_cap),
      .i_search_win       (cfg_search_win),
      .i_tap_thresh       ({cfg_thresh_fall, cfg_thresh_start}),
      .i_lse_thresh       (cfg_lse_thresh),
      .i_dd_tap_thresh    (cfg_dd_tap_thresh),
      .i_dd_lse_thresh    (cfg_dd_lse_thresh),
      .i_dd_ctrl          ({cfg_sweeps, cfg_rel_min}),
      .o_est_mode         (est_mode),
      .o_dd_active        (dd_active),
      .o_constellation    (constellation),
      .o_tap_cap          (tap_cap),
      .o_iter_cap         (iter_cap),
      .o_search_win       (search_win),
      .o_tap_thresh       (tap_thresh),
      .o_lse_thresh       (lse_thresh),
      .o_dd_tap_thresh    (dd_tap_thresh),
      .o_dd_lse_thresh    (dd_lse_thresh),
      .o_dd_ctrl          (dd_ctrl),
      .i_win_start        (win_start),
      .i_win_desc         (win_desc),
      .o_cap_start        (cap_start),
      .o_cap_half         (cap_half),
      .o_cap_abort        (cap_abort),
      .i_cap_done         (cap_done),
      .o_drop             (drop),
      .o_meas_valid       (meas_valid),
      .o_meas_desc        (seq_meas_desc),
      .i_meas_ack         (meas_ack),
      .i_meas_keep        (meas_keep),
      .i_meas_desc        (loops_meas_desc),
      .i_tau_c            (loops_tau_c),
      .i_tau_c_1d         (loops_tau_c_1d),
      .o_fint_tau_c       (fint_tau_c),
      .o_tau_c_1d         (seq_tau_c_1d),
      .o_fft_start        (fft_start),
      .o_fft_inverse      (fft_inverse),
      .o_fft_mode         (fft_mode),
      .o_fft_src_sample   (fft_src_sample),
      .o_fft_src_half     (fft_src_half),
      .o_fft_src_set      (fft_src_set),
      .i_fft_done         (fft_done),
      .i_fft_result_set   (fft_result_set),
      .i_fft_exp          (fft_exp),
      .i_pilot_tm_req     (pilot_tm_req),
      .i_fint_tm_req      (fint_tm_req),
      .i_tapest_tm_req    (tapest_tm_req),
      .i_dd_tm_req        (dd_tm_req),
      .i_eq_tm_req        (eq_tm_req),
      .o_fft_tm_req       (fft_tm_req),
      .i_fft_tm_rsp       (fft_tm_rsp),
      .o_pilot_tm_rsp     (pilot_tm_rsp),
      .o_tapest_tm_rsp    (tapest_tm_rsp),
      .o_dd_tm_rsp        (dd_tm_rsp),
      .o_eq_tm_rsp        (eq_tm_rsp),
      .o_tm_rd_set        (tm_rd_set),
      .o_tm_wr_set        (tm_wr_set),
      .o_est_exp          (est_exp),
      .o_pilot_meas_start (pilot_meas_start),
      .i_pilot_meas_done  (pilot_meas_done),
      .o_pilot_ext_start  (pilot_ext_start),
      .o_pilot_ext_data   (pilot_ext_data),
      .i_pilot_ext_done   (pilot_ext_done),
      .o_tint_store_start (tint_store_start),
      .i_tint_store_idle  (tint_store_idle),
      .o_tint_interp_start(tint_interp_start),
      .i_tint_interp_done (tint_interp_done),
      .o_tint_write_start (tint_write_start),
      .i_tint_write_done  (tint_write_done),
      .o_tint_read_start  (tint_read_start),
      .i_tint_read_done   (tint_read_done),
      .o_tint_wr_slot     (tint_wr_slot),
      .o_tint_rd_slot     (tint_rd_slot),
      .o_fint_start       (fint_start),
      .i_fint_done        (fint_done),
      .o_tapest_start     (tapest_start),
      .o_tapest_op        (tapest_op),
      .i_tapest_done      (tapest_done),
      .i_tapest_taps      (tapest_taps),
      .i_tapest_fallback  (search_fallback),
      .i_tapest_count     (tapest_count),
      .o_tapest_values_1d (tapest_values_1d),
      .o_values_sweeps    (values_sweeps),
      .o_tapest_trial     (tapest_trial),
      .o_grid_est_mode    (grid_est_mode),
      .o_dd_start         (dd_start),
      .i_dd_done          (dd_done),
      .o_eq_start         (eq_start),
      .o_eq_final         (eq_final),
      .o_eq_trial         (eq_trial),
      .i_eq_done          (eq_done),
      .i_eq_dec_err       (eq_dec_err),
      .i_alias_pending    (alias_pending),
      .i_alias_armed      (alias_armed),
      .o_alias_done       (alias_done),
      .o_alias_wins       (alias_wins),
      .o_cur_desc         (cur_desc),
      .o_out_desc         (out_desc),
      .o_out_symbol       (out_symbol),
      .i_occ_clear        (1'b0),
      .o_occ_valid        (occ_valid),
      .o_occ_last         (occ_last),
      .o_occ_peak         (occ_peak)
  );

  // Decision-directed pseudo-pilots, fed by the first equalizer pass
  vb_dd #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_dd (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n[RESET_DD]),
      .i_start        (dd_start),
      .i_mode         (out_desc.mode),
      .i_constellation(constellation),
      .i_rel_min      (dd_ctrl[REL_W-1:0]),
      .i_wr_set       (tm_wr_set),
      .o_busy         (dd_busy),
      .o_done         (dd_done),
      .i_car_valid    (dec_valid),
      .o_car_ready    (dec_ready),
      .i_car_carrier  (dec_carrier),
      .i_car_kind     (dec_kind),
      .i_car_last     (dec_last),
      .i_car_decision ({dec_data.q, dec_data.i}),
      .i_car_rel      (dec_data.reliability),
      .i_car_y        (dec_y),
      .i_car_h        (dec_h),
      .o_sign_addr    (sign_addr[NUM_BRANCHES]),
      .i_sign_word    (sign_word[NUM_BRANCHES]),
      .i_port_busy    (eq_port_busy),
      .o_tm_req       (dd_tm_req)
  );

  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_port_busy
    assign eq_port_busy[branch] = eq_tm_req[branch].valid;
  end

  // The estimators' own lists are emptied as the placement list is
  assign tapest_clear = flush || stopped || (tap_cap == '0);

  // Branches
  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_branch
    localparam int RESET_BASE = RESET_BRANCH + RESET_PER_BRANCH * branch;

    cplx12_t in_sample;
    logic [3:0][31:0] pilot_energy;
    /* verilator lint_off UNUSEDSIGNAL */
    // Job state is tracked by vb_seq from the done pulses, and the loops
    // judge the pilot phase from the energies themselves
    logic fft_busy;
    logic pilot_busy;
    logic pilot_prev_valid;
    logic [1:0] phase_best;
    logic phase_mismatch;
    logic init_busy;
    logic interp_busy;
    logic target_missing;
    logic write_busy;
    logic read_busy;
    logic fint_busy;
    logic tapest_busy;
    vb_tapest_pkg::stop_e tapest_stop;
    logic [vb_tapest_pkg::LSE_W-1:0] tapest_lse;
    logic iter_valid;
    logic iter_commit;
    logic [vb_tapest_pkg::DELAY_W-1:0] iter_delay;
    cplx18_t iter_value;
    logic [vb_tapest_pkg::LSE_W-1:0] iter_lse;
    logic signed [EXP_W-1:0] tap_exp;
    logic [vb_tapest_pkg::DELAY_W-1:0] tap_delay;
    cplx18_t tap_value;
    /* verilator lint_on UNUSEDSIGNAL */
    corr_t pilot_cpe_corr;
    corr_t pilot_slope_corr;
    logic signed [31:0] pilot_tps_metric;
    logic pilot_valid;
    logic pilot_ready;
    grid_pilot_t pilot;
    logic data_valid;
    logic data_ready;
    cplx18_t data;
    logic grid_valid;
    logic grid_ready;
    grid_value_t grid;
    logic fint_grid_ready;
    logic tapest_main_done;
    logic [vb_tapest_pkg::TAP_INDEX_W-1:0] list_index;
    logic value_wr;
    logic [vb_tapest_pkg::TAP_INDEX_W-1:0] value_index;
    cplx18_t value_1d;
    logic pilot_ls_grid_ready;
    logic pilot_ls_done;
    /* verilator lint_off UNUSEDSIGNAL */
    // Pilot count and busy of the one-dimensional job are for debug and the testbench
    logic pilot_ls_busy;
    logic [9:0] pilot_ls_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign in_sample.re = i_s_axis_tdata[branch][SAMPLE_W-1:0];
    assign in_sample.im = i_s_axis_tdata[branch][16+SAMPLE_W-1:16];

    vb_ingress #(
        .SFO_W(SFO_W)
    ) u_ingress (
        .i_clk   (i_clk),
        .i_rst_n (unit_rst_n[RESET_BASE + RESET_INGRESS]),
        .i_valid (accept),
        .i_sample(in_sample),
        .i_cfo   (loops_cfo),
        .i_sfo   (loops_sfo),
        .o_valid (ingress_valid[branch]),
        .o_sample(ingress_sample[branch]),
        .o_extra (ingress_extra[branch])
    );

    vb_fft u_fft (
        .i_clk       (i_clk),
        .i_rst_n     (unit_rst_n[RESET_BASE + RESET_FFT]),
        .i_cap_valid (ingress_valid[branch]),
        .i_cap_sample(ingress_sample[branch]),
        .i_cap_start (cap_start),
        .i_cap_half  (cap_half),
        .i_cap_abort (cap_abort),
        .o_cap_done  (cap_done[branch]),
        .i_start     (fft_start[branch]),
        .i_inverse   (fft_inverse),
        .i_mode      (fft_mode),
        .i_src_sample(fft_src_sample),
        .i_src_half  (fft_src_half),
        .i_src_set   (fft_src_set[branch]),
        .o_done      (fft_done[branch]),
        .o_busy      (fft_busy),
        .o_exp       (fft_exp[branch]),
        .o_result_set(fft_result_set[branch]),
        .i_tm_req    (fft_tm_req[branch]),
        .o_tm_rsp    (fft_tm_rsp[branch])
    );

    vb_pilot u_pilot (
        .i_clk           (i_clk),
        .i_rst_n         (unit_rst_n[RESET_BASE + RESET_PILOT]),
        .i_start_meas    (pilot_meas_start[branch]),
        .i_start_ext     (pilot_ext_start[branch]),
        .o_meas_done     (pilot_meas_done[branch]),
        .o_ext_done      (pilot_ext_done[branch]),
        .o_busy          (pilot_busy),
        .i_set           (tm_rd_set[branch]),
        .i_exp           (fft_exp[branch]),
        .i_ref_scale     (cfg_ref_scale),
        .i_desc          (cur_desc),
        .i_ext_phase     (cur_desc.pilot_phase),
        .i_ext_data      (pilot_ext_data),
        .i_cpe           (loops_cpe),
        .i_ramp          (loops_ramp),
        .i_cp_table      (cp_table),
        .i_cp_count      (cfg_cp_count),
        .i_tps_table     (tps_table),
        .i_tps_count     (cfg_tps_count),
        .o_sign_addr     (sign_addr[branch]),
        .i_sign_word     (sign_word[branch]),
        .o_tm_req        (pilot_tm_req[branch]),
        .i_tm_rsp        (pilot_tm_rsp[branch]),
        .o_phase_energy  (pilot_energy),
        .o_coherent      (coherent[branch]),
        .o_phase_best    (phase_best),
        .o_phase_mismatch(phase_mismatch),
        .o_cpe_corr      (pilot_cpe_corr),
        .o_slope_corr    (pilot_slope_corr),
        .o_tps_metric    (pilot_tps_metric),
        .o_cfo_metric    (cfo_metric[branch]),
        .o_quality       (pilot_quality[branch]),
        .o_power         (pilot_power[branch]),
        .o_votes         (pilot_votes[branch]),
        .o_pilots        (pilot_count[branch]),
        .o_prev_valid    (pilot_prev_valid),
        .o_pilot_valid   (pilot_valid),
        .i_pilot_ready   (pilot_ready),
        .o_pilot         (pilot),
        .o_data_valid    (data_valid),
        .i_data_ready    (data_ready),
        .o_data          (data),
        .o_sat_count     (sat_count[branch])
    );

    assign phase_energy[branch] = pilot_energy;
    assign cpe_corr[branch] = pilot_cpe_corr;
    assign slope_corr[branch] = pilot_slope_corr;
    assign tps_metric[branch] = pilot_tps_metric;

    vb_tint u_tint (
        .i_clk           (i_clk),
        .i_rst_n         (unit_rst_n[RESET_BASE + RESET_TINT]),
        .i_start_store   (tint_store_start[branch]),
        .i_store_desc    (cur_desc),
        .i_pilot_valid   (pilot_valid),
        .o_pilot_ready   (pilot_ready),
        .i_pilot         (pilot),
        .o_store_idle    (tint_store_idle[branch]),
        .o_init_busy     (init_busy),
        .i_start_interp  (tint_interp_start[branch]),
        .i_target_desc   (out_desc),
        .i_est_mode      (grid_est_mode),
        .i_cp_table      (cp_table),
        .i_cp_count      (cfg_cp_count),
        .o_interp_busy   (interp_busy),
        .o_interp_done   (tint_interp_done[branch]),
        .o_target_missing(target_missing),
        .o_grid_valid    (grid_valid),
        .i_grid_ready    (grid_ready),
        .o_grid          (grid),
        .i_mode          (cur_desc.mode),
        .i_start_write   (tint_write_start[branch]),
        .i_wr_slot       (tint_wr_slot),
        .i_data_valid    (data_valid),
        .o_data_ready    (data_ready),
        .i_data          (data),
        .o_write_busy    (write_busy),
        .o_write_done    (tint_write_done[branch]),
        .i_start_read    (tint_read_start[branch]),
        .i_rd_slot       (tint_rd_slot),
        .o_rd_valid      (tint_rd_valid[branch]),
        .i_rd_ready      (eq_rd_ready[branch]),
        .o_rd_data       (tint_rd_data[branch]),
        .o_read_busy     (read_busy),
        .o_read_done     (tint_read_done[branch])
    );

    vb_fint u_fint (
        .i_clk        (i_clk),
        .i_rst_n      (unit_rst_n[RESET_BASE + RESET_FINT]),
        .i_start      (fint_start[branch]),
        .i_mode       (out_desc.mode),
        .i_est_mode   (grid_est_mode),
        .i_pilot_phase(out_desc.pilot_phase),
        .i_tau_c      (FFT_LOG2_MAX'(fint_tau_c)),
        .i_tm_set     (tm_wr_set[branch]),
        .o_busy       (fint_busy),
        .o_done       (fint_done[branch]),
        .i_grid_valid (grid_valid && !tapest_values_1d),
        .o_grid_ready (fint_grid_ready),
        .i_grid       (grid),
        .o_coef_addr  (coef_row_addr[branch]),
        .i_coef_row   (coef_row[branch]),
        .o_tm_req     (fint_tm_req[branch])
    );

    assign tap_commit[branch] = iter_valid && iter_commit;
    assign tap_commit_delay[branch] = iter_delay;

    vb_tapest u_tapest (
        .i_clk            (i_clk),
        .i_rst_n          (unit_rst_n[RESET_BASE + RESET_TAPEST]),
        .i_start          (tapest_start[branch] && !tapest_values_1d),
        .i_op             (tapest_op),
        .i_mode           (out_desc.mode),
        .i_desc           (out_desc),
        .i_tau_c          (fint_tau_c),
        .i_tau_c_1d       (seq_tau_c_1d),
        .i_est_mode       (est_mode),
        .i_tap_cap        (tap_cap),
        .i_iter_cap       (iter_cap),
        .i_search_win     (search_win),
        .i_exp            (fft_exp[branch]),
        .i_thresh_start   (tap_thresh[15:0]),
        .i_thresh_fall    (tap_thresh[31:16]),
        .i_lse_thresh     (lse_thresh),
        .i_dd_thresh_start(dd_tap_thresh[15:0]),
        .i_dd_thresh_fall (dd_tap_thresh[31:16]),
        .i_dd_lse_thresh  (dd_lse_thresh),
        .i_fallback_level (cfg_fallback_level),
        .i_dd_fallback_level(cfg_dd_fallback_level),
        .i_kernel         (kernel),
        .i_gain           (gain),
        .i_trial          (tapest_trial),
        .i_alias_from     (alias_from),
        .i_tm_rd_set      (tm_rd_set[branch]),
        .i_tm_wr_set      (tm_wr_set[branch]),
        .o_busy           (tapest_busy),
        .o_done           (tapest_main_done),
        .o_tm_req         (tapest_tm_req[branch]),
        .i_tm_rsp         (tapest_tm_rsp[branch]),
        .o_search_done    (search_done[branch]),
        .o_search_grid    (search_grid[branch]),
        .o_search_taps    (tapest_taps[branch]),
        .o_iterations     (search_iterations[branch]),
        .o_stop           (tapest_stop),
        .o_lse            (tapest_lse),
        .o_search_fallback(search_fallback[branch]),
        .o_iter_valid     (iter_valid),
        .o_iter_commit    (iter_commit),
        .o_iter_delay     (iter_delay),
        .o_iter_value     (iter_value),
        .o_iter_lse       (iter_lse),
        .i_clear          (tapest_clear),
        .o_tap_count      (tapest_count[branch]),
        .o_tap_exp        (tap_exp),
        .i_tap_index      (list_index),
        .o_tap_delay      (tap_delay),
        .o_tap_value      (tap_value),
        .i_value_wr       (value_wr),
        .i_value_index    (value_index),
        .i_value          (value_1d),
        .i_snap_req       (snap_req[branch]),
        .o_snap_wr        (snap_wr[branch]),
        .o_snap_index     (snap_index[branch]),
        .o_snap_delay     (snap_delay[branch]),
        .o_snap_value     (snap_value[branch]),
        .o_snap_done      (snap_done[branch]),
        .o_snap_count     (snap_count[branch]),
        .o_snap_exp       (snap_exp[branch])
    );

    // One-dimensional tap values, fed by the pilot store in place of vb_fint.
    // Each of the two sees the grid stream only in its own step, because both
    // check that a stalled stream holds its payload.
    vb_tapest_pilot_ls u_pilot_ls (
        .i_clk        (i_clk),
        .i_rst_n      (unit_rst_n[RESET_BASE + RESET_PILOT_LS]),
        .i_start      (tapest_start[branch] && tapest_values_1d),
        .i_mode       (out_desc.mode),
        .i_sweeps     (values_sweeps),
        .i_cir_exp    (tap_exp),
        .i_tap_count  (tapest_count[branch]),
        .o_busy       (pilot_ls_busy),
        .o_done       (pilot_ls_done),
        .o_tap_index  (list_index),
        .i_tap_delay  (tap_delay),
        .i_grid_valid (grid_valid && tapest_values_1d),
        .o_grid_ready (pilot_ls_grid_ready),
        .i_grid       (grid),
        .o_value_wr   (value_wr),
        .o_value_index(value_index),
        .o_value      (value_1d),
        .o_pilot_count(pilot_ls_count)
    );

    assign grid_ready = fint_grid_ready || pilot_ls_grid_ready;
    assign tapest_done[branch] = tapest_main_done || pilot_ls_done;
  end

  // Equalizer and output
  vb_eq #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_eq (
      .i_clk          (i_clk),
      .i_rst_n        (unit_rst_n[RESET_EQ]),
      .i_start        (eq_start),
      .i_final        (eq_final),
      .i_trial        (eq_trial),
      .i_desc         (out_desc),
      .i_constellation(constellation),
      .i_h_set        (tm_rd_set),
      .i_est_exp      (est_exp),
      .i_avg_shift    (cfg_avg_shift),
      .i_noise_clear  (flush),
      .i_branch_ok    (branch_ok),
      .o_busy         (eq_busy),
      .o_done         (eq_done),
      .i_cp_table     (cp_table),
      .i_cp_count     (cfg_cp_count),
      .i_tps_table    (tps_table),
      .i_tps_count    (cfg_tps_count),
      .o_tm_req       (eq_tm_req),
      .i_tm_rsp       (eq_tm_rsp),
      .i_rd_valid     (tint_rd_valid),
      .o_rd_ready     (eq_rd_ready),
      .i_rd_data      (tint_rd_data),
      .o_m_tvalid     (eq_tvalid),
      .i_m_tready     (eq_m_tready),
      .o_m_tdata      (o_m_axis_tdata),
      .o_m_tuser      (o_m_axis_tuser),
      .o_m_tlast      (eq_tlast),
      .o_dec_valid    (dec_valid),
      .i_dec_ready    (dec_ready),
      .o_dec_data     (dec_data),
      .o_dec_carrier  (dec_carrier),
      .o_dec_kind     (dec_kind),
      .o_dec_last     (dec_last),
      .o_dec_y        (dec_y),
      .o_dec_h        (dec_h),
      .o_dec_err      (eq_dec_err),
      .o_mer          (mer),
      .o_mer_tag      (mer_tag),
      .o_mer_valid    (mer_valid)
  );

  // Neither side of the output may see a transfer while a reset is in flight
  assign eq_m_tready = ports_open && i_m_axis_tready;
  assign o_m_axis_tvalid = ports_open && eq_tvalid;

  // The last flag is read from the output FIFO, whose storage has no reset.
  // Gate it with tvalid so that it leaves reset known.
  assign o_m_axis_tlast  = o_m_axis_tvalid && eq_tlast;

  // Checks
  if (vb_loops_pkg::GRID_SPAN_2K != vb_tapest_pkg::SPAN_GRID_2K ||
      vb_loops_pkg::GRID_SPAN_8K != vb_tapest_pkg::SPAN_GRID_8K) begin : g_span_check
    $error("vb_top: the loops read tap delays over another grid span than the search");
  end

`ifndef SYNTHESIS
  ap_tready_pacing :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) slot_open |=> !slot_open [* 3])
  else $error("vb_top: input accepted twice within one slot");

  ap_extra_timing :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) ingress_extra[0] |-> slot_r == SLOT_CNT_W'(1))
  else $error("vb_top: second resampled output outside the slot it belongs to");

  ap_extra_branches :
  assert property (@(posedge i_clk) disable iff (!glue_rst_n) ingress_extra == '0 || &ingress_extra)
  else $error("vb_top: branches disagree on a second resampled output");

  ap_tvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axis_tvalid && !i_m_axis_tready |=> o_m_axis_tvalid && $stable(
      o_m_axis_tdata
  ) && $stable(
      o_m_axis_tuser
  ) && $stable(
      o_m_axis_tlast
  ))
  else $error("vb_top: output changed while stalled");
`endif

endmodule

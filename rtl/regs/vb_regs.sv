// APB4 register file of the receiver
//
// Every access takes exactly one wait state: the first cycle of the access
// phase decodes the address, applies a register write and starts a table read,
// and the second writes a table and returns the response from registers. Configuration fields go straight
// to the receiver, status and statistics are sampled from it, and the tables
// and the channel snapshot sit in their own sub-modules.
module vb_regs
  import vb_pkg::*;
  import vb_regs_pkg::*;
#(
    parameter int NUM_BRANCHES = 1,
    localparam int SIGN_PORTS = NUM_BRANCHES + 1,
    localparam int BRANCH_W = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_bus_open,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every access is allowed whatever its protection type
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Configuration
    output logic                              o_cfg_enable,
    output logic                              o_cfg_force_mode,
    output fft_mode_e                         o_cfg_mode,
    output logic                              o_cfg_force_guard,
    output guard_e                            o_cfg_guard,
    output est_mode_e                         o_cfg_est_mode,
    output logic                              o_cfg_dd_enable,
    output constellation_e                    o_cfg_constellation,
    output logic           [       TAP_W-1:0] o_cfg_tap_cap,
    output logic           [      ITER_W-1:0] o_cfg_iter_cap,
    output logic           [SEARCH_WIN_W-1:0] o_cfg_search_win,
    output logic           [            15:0] o_cfg_thresh_start,
    output logic           [            15:0] o_cfg_thresh_fall,
    output logic           [            31:0] o_cfg_lse_thresh,
    output logic           [            31:0] o_cfg_dd_tap_thresh,
    output logic           [            31:0] o_cfg_dd_lse_thresh,
    output logic           [            15:0] o_cfg_fallback_level,
    output logic           [            15:0] o_cfg_dd_fallback_level,
    output logic           [       REL_W-1:0] o_cfg_rel_min,
    output logic           [             3:0] o_cfg_sweeps,
    output logic           [             3:0] o_cfg_cfo_range,
    output logic           [             7:0] o_cfg_meas_symbols,
    output logic           [            15:0] o_cfg_lock_thresh,
    output logic           [             3:0] o_cfg_lock_vote,
    output logic           [             7:0] o_cfg_lock_symbols,
    output logic           [             7:0] o_cfg_loss_symbols,
    output logic           [             4:0] o_cfg_cfo_kp,
    output logic           [             4:0] o_cfg_cfo_ki,
    output logic           [             4:0] o_cfg_sfo_kp,
    output logic           [             4:0] o_cfg_sfo_ki,
    output logic           [            11:0] o_cfg_margin,
    output logic           [            11:0] o_cfg_backoff,
    output logic signed    [             5:0] o_cfg_ref_scale,
    output logic           [            15:0] o_cfg_tps_sync,
    output logic           [  CP_COUNT_W-1:0] o_cfg_cp_count,
    output logic           [ TPS_COUNT_W-1:0] o_cfg_tps_count,
    output logic           [ AVG_SHIFT_W-1:0] o_cfg_avg_shift,

    // Status
    input logic                             i_stopped,
    input logic                             i_lock,
    input fft_mode_e                        i_mode,
    input guard_e                           i_guard,
    input logic                             i_mode_valid,
    input logic                             i_frame_sync,
    input est_mode_e                        i_est_mode_active,
    input logic                             i_dd_active,
    input logic        [   ACQ_STATE_W-1:0] i_acq_state,
    input logic        [  NUM_BRANCHES-1:0] i_branch_ok,
    input logic        [SYM_IN_FRAME_W-1:0] i_sym_in_frame,
    input logic        [   FRAME_CNT_W-1:0] i_frame_cnt,
    input logic        [         MER_W-1:0] i_mer,
    input logic        [         TAG_W-1:0] i_mer_tag,
    input logic                             i_mer_valid,
    input logic        [         OCC_W-1:0] i_occ_last,
    input logic                             i_occ_valid,
    input logic signed [       PHASE_W-1:0] i_cfo,
    input logic signed [         SFO_W-1:0] i_sfo,
    input logic        [      WINDOW_W-1:0] i_window,
    input logic signed [         TAU_W-1:0] i_tau_c,
    input logic        [         TAP_W-1:0] i_tap_cap_active,

    // Tap statistics, one search result per branch
    input logic [NUM_BRANCHES-1:0]             i_search_done,
    input logic [NUM_BRANCHES-1:0]             i_search_grid,
    input logic [NUM_BRANCHES-1:0][ TAP_W-1:0] i_search_taps,
    input logic [NUM_BRANCHES-1:0][ITER_W-1:0] i_search_iterations,
    input logic [NUM_BRANCHES-1:0]             i_search_fallback,

    // Events
    input  logic                   i_evt_lock_loss,
    input  logic                   i_evt_drop,
    input  logic                   i_evt_slip,
    input  logic                   i_evt_sat,
    input  logic [SAT_COUNT_W-1:0] i_sat_count,
    input  logic                   i_evt_symbol_out,
    input  logic                   i_evt_alias_done,
    input  logic                   i_evt_alias_wins,
    input  logic                   i_tps_valid,
    input  logic [    TPS_MAX-1:0] i_tps_bits,
    input  logic [    TPS_MAX-1:0] i_tps_mask,
    output logic                   o_irq,

    // Tables
    output logic [          CP_MAX-1:0][ CARRIER_W-1:0] o_cp_table,
    output logic [         TPS_MAX-1:0][ CARRIER_W-1:0] o_tps_table,
    input  logic [     SIGN_ADDR_W-1:0]                 i_sign_addr    [  SIGN_PORTS],
    output logic [                31:0]                 o_sign_word    [  SIGN_PORTS],
    input  logic [ COEF_ROW_ADDR_W-1:0]                 i_coef_row_addr[NUM_BRANCHES],
    output logic [        4*COEF_W-1:0]                 o_coef_row     [NUM_BRANCHES],
    output logic [TBL_KERNEL_WORDS-1:0][    MANT_W-1:0] o_kernel,
    output logic [  TBL_GAIN_WORDS-1:0][TBL_GAIN_W-1:0] o_gain,

    // Snapshot, one tap-list port per branch
    input  logic    [NUM_BRANCHES-1:0]                   i_snap_wr,
    input  logic    [NUM_BRANCHES-1:0][SNAP_INDEX_W-1:0] i_snap_index,
    input  logic    [NUM_BRANCHES-1:0][SNAP_DELAY_W-1:0] i_snap_delay,
    input  cplx18_t [NUM_BRANCHES-1:0]                   i_snap_value,
    input  logic    [NUM_BRANCHES-1:0][       TAP_W-1:0] i_snap_count,
    input  logic    [NUM_BRANCHES-1:0][       EXP_W-1:0] i_snap_exp,
    input  logic    [       TAG_W-1:0]                   i_snap_tag,
    input  logic    [NUM_BRANCHES-1:0]                   i_snap_done,
    output logic    [NUM_BRANCHES-1:0]                   o_snap_req
);

  localparam logic [31:0] BUILD_VALUE = {8'd0, 8'(ITER_MAX), 8'(TAP_MAX), 4'd0, 4'(NUM_BRANCHES)};
  localparam logic [31:0] VERSION_VALUE = {16'd0, VERSION_MAJOR, VERSION_MINOR};
  localparam logic [31:0] COUNT_MAX = '1;
  localparam logic [5:0] WINDOW_SIGN = 6'(TBL_SIGN_BASE >> 10);
  localparam logic [5:0] WINDOW_CP = 6'(TBL_CP_BASE >> 10);
  localparam logic [5:0] WINDOW_TPS = 6'(TBL_TPS_BASE >> 10);
  localparam logic [5:0] WINDOW_COEF = 6'(TBL_COEF_BASE >> 10);
  localparam logic [5:0] WINDOW_KERNEL = 6'(TBL_KERNEL_BASE >> 10);
  localparam logic [5:0] WINDOW_GAIN = 6'(TBL_GAIN_BASE >> 10);
  localparam logic [7:0] WINDOW_SNAP = 8'(TBL_SNAP_BASE >> 8);

  // APB response
  logic                                            first;
  logic                                            pready_r;
  logic                                            pslverr_r;
  logic                                            pslverr_nxt;
  logic        [  APB_DATA_W-1:0]                  prdata_r;
  logic        [  APB_DATA_W-1:0]                  prdata_nxt;
  logic                                            table_rd_r;
  logic                                            snap_rd_r;

  // Decode
  logic                                            aligned;
  logic                                            reg_hit;
  logic                                            reg_ro;
  logic        [            31:0]                  reg_rdata;
  logic                                            table_hit;
  table_e                                          table_sel;
  logic        [             7:0]                  table_index;
  logic                                            snap_hit;
  logic        [    BRANCH_W-1:0]                  snap_branch;
  logic                                            access_ok;
  logic                                            do_write;
  logic                                            do_read;
  logic        [            31:0]                  byte_mask;
  logic                                            entry_ok;
  logic                                            cp_multiple_r;
  logic                                            position_in_range_r;
  logic                                            table_wr;
  logic                                            table_rd;
  logic                                            snap_rd;

  // Table and snapshot request, registered ahead of the RAM pins
  logic                                            setup;
  logic        [             7:0]                  request_index_r;
  table_e                                          request_table_r;
  logic        [            31:0]                  request_data_r;
  logic        [    BRANCH_W-1:0]                  request_branch_r;
  logic                                            table_read_start_r;
  logic                                            snap_read_start_r;
  logic                                            table_write_r;
  logic        [            31:0]                  table_rdata;
  logic        [            31:0]                  snap_rdata;
  logic        [NUM_BRANCHES-1:0][           31:0] snap_info;
  logic                                            snap_pending;
  logic                                            snap_ready;
  logic                                            snap_req;

  // Read-write registers
  ctrl_t                                           ctrl_r;
  ctrl_t                                           ctrl_nxt;
  est_ctrl_t                                       est_ctrl_r;
  est_ctrl_t                                       est_ctrl_nxt;
  tap_thresh_t                                     tap_thresh_r;
  tap_thresh_t                                     tap_thresh_nxt;
  logic        [            31:0]                  lse_thresh_r;
  logic        [            31:0]                  lse_thresh_nxt;
  tap_thresh_t                                     dd_tap_thresh_r;
  tap_thresh_t                                     dd_tap_thresh_nxt;
  logic        [            31:0]                  dd_lse_thresh_r;
  logic        [            31:0]                  dd_lse_thresh_nxt;
  logic        [            31:0]                  fallback_r;
  logic        [            31:0]                  fallback_nxt;
  dd_ctrl_t                                        dd_ctrl_r;
  dd_ctrl_t                                        dd_ctrl_nxt;
  acq_ctrl_t                                       acq_ctrl_r;
  acq_ctrl_t                                       acq_ctrl_nxt;
  lock_ctrl_t                                      lock_ctrl_r;
  lock_ctrl_t                                      lock_ctrl_nxt;
  logic        [             3:0]                  lock_vote_r;
  logic        [             3:0]                  lock_vote_nxt;
  loop_ctrl_t                                      cfo_loop_r;
  loop_ctrl_t                                      cfo_loop_nxt;
  loop_ctrl_t                                      sfo_loop_r;
  loop_ctrl_t                                      sfo_loop_nxt;
  win_ctrl_t                                       win_ctrl_r;
  win_ctrl_t                                       win_ctrl_nxt;
  logic        [            31:0]                  scale_r;
  logic        [            31:0]                  scale_nxt;
  logic        [            31:0]                  tps_sync_r;
  logic        [            31:0]                  tps_sync_nxt;
  table_size_t                                     table_size_r;
  table_size_t                                     table_size_nxt;
  logic        [            31:0]                  noise_ctrl_r;
  logic        [            31:0]                  noise_ctrl_nxt;
  logic        [       IRQ_W-1:0]                  irq_enable_r;
  logic        [       IRQ_W-1:0]                  irq_enable_nxt;

  // Status, statistics and interrupt state
  logic        [       IRQ_W-1:0]                  irq_status_r;
  logic        [       IRQ_W-1:0]                  irq_status_nxt;
  logic        [       IRQ_W-1:0]                  irq_clear;
  logic        [       IRQ_W-1:0]                  irq_event;
  logic        [     TPS_MAX-1:0]                  tps_bits_r;
  logic        [     TPS_MAX-1:0]                  tps_mask_r;
  logic        [            31:0]                  mer_r;
  logic        [       OCC_W-1:0]                  occ_last_r;
  logic        [       OCC_W-1:0]                  occ_peak_r;
  logic        [       OCC_W-1:0]                  occ_peak_nxt;
  logic                                            count_clear;
  logic        [            31:0]                  cnt_symbols_r;
  logic        [            31:0]                  cnt_drop_r;
  logic        [            31:0]                  cnt_slip_r;
  logic        [            31:0]                  cnt_sat_r;
  logic        [            31:0]                  cnt_loss_r;
  logic        [            31:0]                  cnt_fallback_r;
  logic        [            31:0]                  cnt_alias_r;
  logic        [            31:0]                  cnt_alias_win_r;
  logic        [NUM_BRANCHES-1:0]                  stat_fallback_r;
  logic        [TPS_WORDS*32-1:0]                  tps_bits_words;
  tap_stat_t   [NUM_BRANCHES-1:0]                  tap_stat_r;
  tap_stat_t   [NUM_BRANCHES-1:0]                  tap_stat_nxt;
  logic        [NUM_BRANCHES-1:0][STAT_TAPS_W-1:0] stat_taps_r;
  logic        [NUM_BRANCHES-1:0][STAT_ITER_W-1:0] stat_iter_r;
  logic        [TPS_WORDS*32-1:0]                  tps_mask_words;

  function automatic logic [31:0] count_add(input logic [31:0] count, input logic clear,
                                            input logic [31:0] increment);
    logic [32:0] sum;
    sum = {1'b0, clear ? 32'd0 : count} + {1'b0, increment};
    return sum[32] ? COUNT_MAX : sum[31:0];
  endfunction

  // Multiple of three from the base-4 digit sum, because 4 mod 3 is 1
  function automatic logic multiple_of_three(input logic [CARRIER_W-1:0] value);
    localparam int DIGITS = (CARRIER_W + 1) / 2;
    logic [2*DIGITS-1:0] padded;
    logic [4:0] digit_sum;
    logic [2:0] folded;
    logic [2:0] refolded;
    padded = (2 * DIGITS)'(value);
    digit_sum = '0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      digit_sum = digit_sum + 5'(padded[2*digit+:2]);
    end
    folded   = 3'(digit_sum[1:0]) + 3'(digit_sum[3:2]) + 3'(digit_sum[4]);
    refolded = 3'(folded[1:0]) + 3'(folded[2]);
    return (refolded == 3'd0) || (refolded == 3'd3);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] current, input logic [31:0] mask,
                                        input logic [31:0] bytes, input logic [31:0] data);
    return ((current & ~bytes) | (data & bytes)) & mask;
  endfunction

  // Reset gates the access itself, because the tables have no reset and
  // pready_r is low in reset, so a held access phase would write every cycle
  assign first = i_rst_n && i_psel && i_penable && !pready_r;
  assign setup = i_psel && !i_penable;
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign byte_mask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign tps_bits_words = (TPS_WORDS * 32)'(tps_bits_r);
  assign tps_mask_words = (TPS_WORDS * 32)'(tps_mask_r);

  // Register decode and read data
  always_comb begin
    reg_hit = 1'b1;
    reg_ro = 1'b1;
    reg_rdata = '0;
    case (i_paddr)
      REG_ID: reg_rdata = ID_VALUE;
      REG_BUILD: reg_rdata = BUILD_VALUE;
      REG_VERSION: reg_rdata = VERSION_VALUE;
      REG_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = ctrl_r;
      end
      REG_STATUS: begin
        reg_rdata[0] = i_stopped;
        reg_rdata[1] = i_lock;
        reg_rdata[2] = i_mode;
        reg_rdata[4:3] = i_guard;
        reg_rdata[5] = i_mode_valid;
        reg_rdata[6] = i_frame_sync;
        reg_rdata[7] = i_est_mode_active;
        reg_rdata[8] = i_dd_active;
        reg_rdata[11:9] = i_acq_state;
        reg_rdata[12+:NUM_BRANCHES] = i_branch_ok;
      end
      REG_IRQ_STATUS: begin
        reg_ro = 1'b0;
        reg_rdata = 32'(irq_status_r);
      end
      REG_IRQ_ENABLE: begin
        reg_ro = 1'b0;
        reg_rdata = 32'(irq_enable_r);
      end
      REG_EST_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = est_ctrl_r;
      end
      REG_TAP_THRESH: begin
        reg_ro = 1'b0;
        reg_rdata = tap_thresh_r;
      end
      REG_LSE_THRESH: begin
        reg_ro = 1'b0;
        reg_rdata = lse_thresh_r;
      end
      REG_DD_TAP_THRESH: begin
        reg_ro = 1'b0;
        reg_rdata = dd_tap_thresh_r;
      end
      REG_DD_LSE_THRESH: begin
        reg_ro = 1'b0;
        reg_rdata = dd_lse_thresh_r;
      end
      REG_FALLBACK: begin
        reg_ro = 1'b0;
        reg_rdata = fallback_r;
      end
      REG_DD_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = dd_ctrl_r;
      end
      REG_ACQ_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = acq_ctrl_r;
      end
      REG_LOCK_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = lock_ctrl_r;
      end
      REG_LOCK_VOTE: begin
        reg_ro = 1'b0;
        reg_rdata = 32'(lock_vote_r);
      end
      REG_CFO_LOOP: begin
        reg_ro = 1'b0;
        reg_rdata = cfo_loop_r;
      end
      REG_SFO_LOOP: begin
        reg_ro = 1'b0;
        reg_rdata = sfo_loop_r;
      end
      REG_WIN_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = win_ctrl_r;
      end
      REG_SCALE: begin
        reg_ro = 1'b0;
        reg_rdata = scale_r;
      end
      REG_TPS_SYNC: begin
        reg_ro = 1'b0;
        reg_rdata = tps_sync_r;
      end
      REG_TABLE_SIZE: begin
        reg_ro = 1'b0;
        reg_rdata = table_size_r;
      end
      REG_NOISE_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = noise_ctrl_r;
      end
      REG_TPS_BITS0: reg_rdata = tps_bits_words[0+:32];
      REG_TPS_BITS1: reg_rdata = tps_bits_words[32+:32];
      REG_TPS_BITS2: reg_rdata = tps_bits_words[64+:32];
      REG_TPS_MASK0: reg_rdata = tps_mask_words[0+:32];
      REG_TPS_MASK1: reg_rdata = tps_mask_words[32+:32];
      REG_TPS_MASK2: reg_rdata = tps_mask_words[64+:32];
      REG_FRAME: begin
        reg_rdata[SYM_IN_FRAME_W-1:0] = i_sym_in_frame;
        reg_rdata[8+:FRAME_CNT_W] = i_frame_cnt;
        reg_rdata[16] = i_frame_sync;
      end
      REG_MER: reg_rdata = mer_r;
      REG_OCC_LAST: reg_rdata = 32'(occ_last_r);
      REG_OCC_PEAK: reg_rdata = 32'(occ_peak_r);
      REG_CNT_SYMBOLS: reg_rdata = cnt_symbols_r;
      REG_CNT_DROP: reg_rdata = cnt_drop_r;
      REG_CNT_SLIP: reg_rdata = cnt_slip_r;
      REG_CNT_SAT: reg_rdata = cnt_sat_r;
      REG_CNT_LOSS: reg_rdata = cnt_loss_r;
      REG_CNT_FALLBACK: reg_rdata = cnt_fallback_r;
      REG_CNT_ALIAS: reg_rdata = cnt_alias_r;
      REG_CNT_ALIAS_WIN: reg_rdata = cnt_alias_win_r;
      REG_CNT_CLEAR: reg_ro = 1'b0;
      REG_TAP_STAT0: reg_rdata = tap_stat_r[0];
      REG_TAP_STAT1: reg_rdata = (NUM_BRANCHES > 1) ? tap_stat_r[NUM_BRANCHES-1] : '0;
      REG_CFO: reg_rdata = 32'(i_cfo);
      REG_SFO: reg_rdata = 32'(i_sfo);
      REG_WINDOW: reg_rdata = 32'(i_window);
      REG_TAU_C: reg_rdata = {18'd0, i_tau_c};
      REG_SNAP_CTRL: begin
        reg_ro = 1'b0;
        reg_rdata = {30'd0, snap_ready, snap_pending};
      end
      REG_SNAP_INFO0: reg_rdata = snap_info[0];
      REG_SNAP_INFO1: reg_rdata = (NUM_BRANCHES > 1) ? snap_info[NUM_BRANCHES-1] : '0;
      default: reg_hit = 1'b0;
    endcase
  end

  // Table and snapshot windows
  always_comb begin
    table_hit = 1'b0;
    table_sel = TABLE_SIGN;
    table_index = i_paddr[9:2];
    snap_hit = 1'b0;
    snap_branch = '0;
    case (i_paddr[15:10])
      WINDOW_SIGN: begin
        table_hit = (int'(table_index) < SIGN_WORDS);
        table_sel = TABLE_SIGN;
      end
      WINDOW_CP: begin
        table_hit = (int'(table_index) < CP_MAX);
        table_sel = TABLE_CP;
      end
      WINDOW_TPS: begin
        table_hit = (int'(table_index) < TPS_MAX);
        table_sel = TABLE_TPS;
      end
      WINDOW_COEF: begin
        table_hit = 1'b1;
        table_sel = TABLE_COEF;
      end
      WINDOW_KERNEL: begin
        table_hit = (int'(table_index) < TBL_KERNEL_WORDS);
        table_sel = TABLE_KERNEL;
      end
      WINDOW_GAIN: begin
        table_hit = (int'(table_index) < TBL_GAIN_WORDS);
        table_sel = TABLE_GAIN;
      end
      default: ;
    endcase
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      if ((i_paddr[15:8] == WINDOW_SNAP + 8'(branch)) && (int'(i_paddr[7:2]) < TBL_SNAP_WORDS)) begin
        snap_hit = 1'b1;
        snap_branch = BRANCH_W'(branch);
      end
    end
  end

  // Table request. No APB port may reach a RAM pin in the same cycle, because
  // a port path is shorter than the macros' hold time. Address, data and the
  // position checks are taken in the setup phase, where APB4 already holds
  // them. A read starts from a registered strobe in the first access cycle and
  // a write lands in the second.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      request_index_r <= table_index;
      request_table_r <= table_sel;
      request_data_r <= i_pwdata;
      request_branch_r <= snap_branch;
      cp_multiple_r <= multiple_of_three(i_pwdata[CARRIER_W-1:0]);
      position_in_range_r <= (int'(i_pwdata[CARRIER_W-1:0]) < CARRIERS_8K);
    end
  end

  // A read start has no reset, so a setup phase in the last reset cycle still
  // reads for an access phase after it. A spare RAM read changes nothing.
  always_ff @(posedge i_clk) begin
    table_read_start_r <= setup && !i_pwrite && table_hit;
    snap_read_start_r  <= setup && !i_pwrite && snap_hit;
  end

  always_comb begin
    case (table_sel)
      TABLE_CP:  entry_ok = cp_multiple_r && position_in_range_r;
      TABLE_TPS: entry_ok = position_in_range_r;
      default:   entry_ok = 1'b1;
    endcase
  end

  always_comb begin
    access_ok = 1'b0;
    if (aligned) begin
      if (reg_hit) begin
        access_ok = !(i_pwrite && reg_ro);
      end else if (table_hit) begin
        access_ok = i_stopped && (!i_pwrite || ((i_pstrb == 4'hF) && entry_ok));
      end else if (snap_hit) begin
        access_ok = !i_pwrite;
      end
    end
  end

  assign do_write = first && i_pwrite && access_ok;
  assign do_read = first && !i_pwrite && access_ok;
  assign table_wr = do_write && table_hit;
  assign table_rd = do_read && table_hit;
  assign snap_rd = do_read && snap_hit;
  assign pslverr_nxt = first && !access_ok;
  assign prdata_nxt = (do_read && reg_hit) ? reg_rdata : '0;

  // Register writes
  always_comb begin
    ctrl_nxt = ctrl_r;
    est_ctrl_nxt = est_ctrl_r;
    tap_thresh_nxt = tap_thresh_r;
    lse_thresh_nxt = lse_thresh_r;
    dd_tap_thresh_nxt = dd_tap_thresh_r;
    dd_lse_thresh_nxt = dd_lse_thresh_r;
    fallback_nxt = fallback_r;
    dd_ctrl_nxt = dd_ctrl_r;
    acq_ctrl_nxt = acq_ctrl_r;
    lock_ctrl_nxt = lock_ctrl_r;
    lock_vote_nxt = lock_vote_r;
    cfo_loop_nxt = cfo_loop_r;
    sfo_loop_nxt = sfo_loop_r;
    win_ctrl_nxt = win_ctrl_r;
    scale_nxt = scale_r;
    tps_sync_nxt = tps_sync_r;
    table_size_nxt = table_size_r;
    noise_ctrl_nxt = noise_ctrl_r;
    irq_enable_nxt = irq_enable_r;
    irq_clear = '0;
    count_clear = 1'b0;
    snap_req = 1'b0;

    if (do_write && reg_hit) begin
      case (i_paddr)
        REG_CTRL: ctrl_nxt = merge(ctrl_r, CTRL_MASK, byte_mask, i_pwdata);
        REG_IRQ_STATUS: irq_clear = IRQ_W'(i_pwdata & byte_mask);
        REG_IRQ_ENABLE:
        irq_enable_nxt = IRQ_W'(merge(32'(irq_enable_r), IRQ_MASK, byte_mask, i_pwdata));
        REG_EST_CTRL: begin
          est_ctrl_nxt = merge(est_ctrl_r, EST_CTRL_MASK, byte_mask, i_pwdata);
          if (int'(est_ctrl_nxt.tap_cap) > TAP_MAX) begin
            est_ctrl_nxt.tap_cap = TAP_W'(TAP_MAX);
          end
          if (int'(est_ctrl_nxt.iter_cap) > ITER_MAX) begin
            est_ctrl_nxt.iter_cap = ITER_W'(ITER_MAX);
          end
          if (int'(est_ctrl_nxt.search_win) > SEARCH_WIN_MAX) begin
            est_ctrl_nxt.search_win = SEARCH_WIN_W'(SEARCH_WIN_MAX);
          end
        end
        REG_TAP_THRESH: tap_thresh_nxt = merge(tap_thresh_r, '1, byte_mask, i_pwdata);
        REG_LSE_THRESH: lse_thresh_nxt = merge(lse_thresh_r, '1, byte_mask, i_pwdata);
        REG_DD_TAP_THRESH: dd_tap_thresh_nxt = merge(dd_tap_thresh_r, '1, byte_mask, i_pwdata);
        REG_DD_LSE_THRESH: dd_lse_thresh_nxt = merge(dd_lse_thresh_r, '1, byte_mask, i_pwdata);
        REG_FALLBACK: fallback_nxt = merge(fallback_r, '1, byte_mask, i_pwdata);
        REG_DD_CTRL: begin
          dd_ctrl_nxt = merge(dd_ctrl_r, DD_CTRL_MASK, byte_mask, i_pwdata);
          if (dd_ctrl_nxt.sweeps == '0) begin
            dd_ctrl_nxt.sweeps = 4'(SWEEPS_MIN);
          end else if (int'(dd_ctrl_nxt.sweeps) > SWEEPS_MAX) begin
            dd_ctrl_nxt.sweeps = 4'(SWEEPS_MAX);
          end
        end
        REG_ACQ_CTRL: begin
          acq_ctrl_nxt = merge(acq_ctrl_r, ACQ_CTRL_MASK, byte_mask, i_pwdata);
          if (int'(acq_ctrl_nxt.cfo_range) > CFO_RANGE_MAX) begin
            acq_ctrl_nxt.cfo_range = 4'(CFO_RANGE_MAX);
          end
        end
        REG_LOCK_CTRL: lock_ctrl_nxt = merge(lock_ctrl_r, '1, byte_mask, i_pwdata);
        REG_LOCK_VOTE: lock_vote_nxt = i_pstrb[0] ? i_pwdata[3:0] : lock_vote_r;
        REG_CFO_LOOP: cfo_loop_nxt = merge(cfo_loop_r, LOOP_CTRL_MASK, byte_mask, i_pwdata);
        REG_SFO_LOOP: sfo_loop_nxt = merge(sfo_loop_r, LOOP_CTRL_MASK, byte_mask, i_pwdata);
        REG_WIN_CTRL: win_ctrl_nxt = merge(win_ctrl_r, WIN_CTRL_MASK, byte_mask, i_pwdata);
        REG_SCALE: scale_nxt = merge(scale_r, SCALE_MASK, byte_mask, i_pwdata);
        REG_TPS_SYNC: tps_sync_nxt = merge(tps_sync_r, TPS_SYNC_MASK, byte_mask, i_pwdata);
        REG_TABLE_SIZE: begin
          table_size_nxt = merge(table_size_r, TABLE_SIZE_MASK, byte_mask, i_pwdata);
          if (int'(table_size_nxt.cp_count) > CP_MAX) begin
            table_size_nxt.cp_count = CP_COUNT_W'(CP_MAX);
          end
          if (int'(table_size_nxt.tps_count) > TPS_MAX) begin
            table_size_nxt.tps_count = TPS_COUNT_W'(TPS_MAX);
          end
        end
        REG_NOISE_CTRL: noise_ctrl_nxt = merge(noise_ctrl_r, NOISE_CTRL_MASK, byte_mask, i_pwdata);
        REG_CNT_CLEAR: count_clear = i_pstrb[0] && i_pwdata[0];
        REG_SNAP_CTRL: snap_req = i_pstrb[0] && i_pwdata[0];
        default: ;
      endcase
    end
  end

  // Interrupt status, an event wins over a clearing write
  assign irq_event[IRQ_LOCK_LOSS] = i_evt_lock_loss;
  assign irq_event[IRQ_SYM_DROP] = i_evt_drop;
  assign irq_event[IRQ_TPS_READY] = i_tps_valid;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;

  // Peak occupancy, a clear in the cycle of a new value keeps the new value
  always_comb begin
    occ_peak_nxt = count_clear ? '0 : occ_peak_r;
    if (i_occ_valid && (i_occ_last > occ_peak_nxt)) begin
      occ_peak_nxt = i_occ_last;
    end
  end

  // Tap statistics. A grid search starts the sum of a symbol and the
  // decision-directed search adds to it, and the sum is taken when the symbol
  // leaves. Peaks follow the rule of OCC_PEAK.
  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      tap_stat_nxt[branch] = tap_stat_r[branch];
      if (count_clear) begin
        tap_stat_nxt[branch].taps_peak = '0;
        tap_stat_nxt[branch].iter_peak = '0;
      end
      if (i_evt_symbol_out) begin
        tap_stat_nxt[branch].taps = stat_taps_r[branch];
        tap_stat_nxt[branch].iterations = stat_iter_r[branch];
        if (stat_taps_r[branch] > tap_stat_nxt[branch].taps_peak) begin
          tap_stat_nxt[branch].taps_peak = stat_taps_r[branch];
        end
        if (stat_iter_r[branch] > tap_stat_nxt[branch].iter_peak) begin
          tap_stat_nxt[branch].iter_peak = stat_iter_r[branch];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_stat_r      <= '0;
      stat_taps_r     <= '0;
      stat_iter_r     <= '0;
      stat_fallback_r <= '0;
    end else begin
      tap_stat_r <= tap_stat_nxt;
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        if (i_evt_symbol_out) begin
          stat_taps_r[branch]     <= '0;
          stat_iter_r[branch]     <= '0;
          stat_fallback_r[branch] <= 1'b0;
        end else if (i_search_done[branch] && i_search_grid[branch]) begin
          stat_taps_r[branch]     <= STAT_TAPS_W'(i_search_taps[branch]);
          stat_iter_r[branch]     <= STAT_ITER_W'(i_search_iterations[branch]);
          stat_fallback_r[branch] <= i_search_fallback[branch];
        end else if (i_search_done[branch]) begin
          stat_taps_r[branch] <= stat_taps_r[branch] + STAT_TAPS_W'(i_search_taps[branch]);
          stat_iter_r[branch] <= stat_iter_r[branch] + STAT_ITER_W'(i_search_iterations[branch]);
          stat_fallback_r[branch] <= stat_fallback_r[branch] || i_search_fallback[branch];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r        <= 1'b0;
      pslverr_r       <= 1'b0;
      prdata_r        <= '0;
      table_rd_r      <= 1'b0;
      snap_rd_r       <= 1'b0;
      table_write_r   <= 1'b0;
      ctrl_r          <= '0;
      est_ctrl_r      <= EST_CTRL_RESET;
      tap_thresh_r    <= '0;
      lse_thresh_r    <= '0;
      dd_tap_thresh_r <= '0;
      dd_lse_thresh_r <= '0;
      fallback_r      <= FALLBACK_RESET;
      dd_ctrl_r       <= DD_CTRL_RESET;
      acq_ctrl_r      <= ACQ_CTRL_RESET;
      lock_ctrl_r     <= LOCK_CTRL_RESET;
      lock_vote_r     <= LOCK_VOTE_RESET[3:0];
      cfo_loop_r      <= CFO_LOOP_RESET;
      sfo_loop_r      <= SFO_LOOP_RESET;
      win_ctrl_r      <= WIN_CTRL_RESET;
      scale_r         <= '0;
      tps_sync_r      <= TPS_SYNC_RESET;
      table_size_r    <= '0;
      noise_ctrl_r    <= NOISE_CTRL_RESET;
      irq_enable_r    <= '0;
      irq_status_r    <= '0;
      tps_bits_r      <= '0;
      tps_mask_r      <= '0;
      mer_r           <= '0;
      occ_last_r      <= '0;
      occ_peak_r      <= '0;
      cnt_symbols_r   <= '0;
      cnt_drop_r      <= '0;
      cnt_slip_r      <= '0;
      cnt_sat_r       <= '0;
      cnt_loss_r      <= '0;
      cnt_fallback_r  <= '0;
      cnt_alias_r     <= '0;
      cnt_alias_win_r <= '0;
    end else begin
      pready_r        <= first;
      pslverr_r       <= pslverr_nxt;
      prdata_r        <= prdata_nxt;
      table_rd_r      <= table_rd;
      snap_rd_r       <= snap_rd;
      table_write_r   <= table_wr;
      ctrl_r          <= ctrl_nxt;
      est_ctrl_r      <= est_ctrl_nxt;
      tap_thresh_r    <= tap_thresh_nxt;
      lse_thresh_r    <= lse_thresh_nxt;
      dd_tap_thresh_r <= dd_tap_thresh_nxt;
      dd_lse_thresh_r <= dd_lse_thresh_nxt;
      fallback_r      <= fallback_nxt;
      dd_ctrl_r       <= dd_ctrl_nxt;
      acq_ctrl_r      <= acq_ctrl_nxt;
      lock_ctrl_r     <= lock_ctrl_nxt;
      lock_vote_r     <= lock_vote_nxt;
      cfo_loop_r      <= cfo_loop_nxt;
      sfo_loop_r      <= sfo_loop_nxt;
      win_ctrl_r      <= win_ctrl_nxt;
      scale_r         <= scale_nxt;
      tps_sync_r      <= tps_sync_nxt;
      table_size_r    <= table_size_nxt;
      noise_ctrl_r    <= noise_ctrl_nxt;
      irq_enable_r    <= irq_enable_nxt;
      irq_status_r    <= irq_status_nxt;
      if (i_tps_valid) begin
        tps_bits_r <= i_tps_bits;
        tps_mask_r <= i_tps_mask;
      end
      if (i_mer_valid) begin
        mer_r <= {i_mer_tag[15:0], i_mer};
      end
      if (i_occ_valid) begin
        occ_last_r <= i_occ_last;
      end
      occ_peak_r    <= occ_peak_nxt;
      cnt_symbols_r <= count_add(cnt_symbols_r, count_clear, 32'(i_evt_symbol_out));
      cnt_drop_r    <= count_add(cnt_drop_r, count_clear, 32'(i_evt_drop));
      cnt_slip_r    <= count_add(cnt_slip_r, count_clear, 32'(i_evt_slip));
      cnt_sat_r     <= count_add(cnt_sat_r, count_clear, i_evt_sat ? 32'(i_sat_count) : 32'd0);
      cnt_loss_r    <= count_add(cnt_loss_r, count_clear, 32'(i_evt_lock_loss));
      cnt_fallback_r <= count_add(
          cnt_fallback_r, count_clear, 32'(i_evt_symbol_out && (stat_fallback_r != '0))
      );
      cnt_alias_r <= count_add(cnt_alias_r, count_clear, 32'(i_evt_alias_done));
      cnt_alias_win_r <= count_add(
          cnt_alias_win_r, count_clear, 32'(i_evt_alias_done && i_evt_alias_wins)
      );
    end
  end

  // Tables and snapshot
  vb_regs_tables #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_tables (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr           (table_write_r),
      .i_rd           (table_rd),
      .i_rd_start     (table_read_start_r),
      .i_table        (request_table_r),
      .i_index        (request_index_r),
      .i_wdata        (request_data_r),
      .o_rdata        (table_rdata),
      .i_running      (!i_stopped),
      .o_cp_table     (o_cp_table),
      .o_tps_table    (o_tps_table),
      .o_kernel       (o_kernel),
      .o_gain         (o_gain),
      .i_sign_addr    (i_sign_addr),
      .o_sign_word    (o_sign_word),
      .i_coef_row_addr(i_coef_row_addr),
      .o_coef_row     (o_coef_row)
  );

  vb_regs_snap #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_snap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (snap_req),
      .o_pending   (snap_pending),
      .o_ready     (snap_ready),
      .o_need      (o_snap_req),
      .i_snap_wr   (i_snap_wr),
      .i_snap_index(i_snap_index),
      .i_snap_delay(i_snap_delay),
      .i_snap_value(i_snap_value),
      .i_snap_count(i_snap_count),
      .i_snap_exp  (i_snap_exp),
      .i_snap_tag  (i_snap_tag),
      .i_snap_done (i_snap_done),
      .i_no_taps   (i_evt_symbol_out && (i_tap_cap_active == '0)),
      .i_rd        (snap_read_start_r),
      .i_rd_branch (request_branch_r),
      .i_rd_word   (request_index_r[5:0]),
      .o_rdata     (snap_rdata),
      .o_info      (snap_info)
  );

  // Outputs
  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r;
  assign o_prdata = table_rd_r ? table_rdata : (snap_rd_r ? snap_rdata : prdata_r);
  assign o_irq = |(irq_status_r & irq_enable_r);

  assign o_cfg_enable = ctrl_r.enable;
  assign o_cfg_force_mode = ctrl_r.force_mode;
  assign o_cfg_mode = fft_mode_e'(ctrl_r.mode);
  assign o_cfg_force_guard = ctrl_r.force_guard;
  assign o_cfg_guard = guard_e'(ctrl_r.guard);
  assign o_cfg_est_mode = est_mode_e'(ctrl_r.est_mode);
  assign o_cfg_dd_enable = ctrl_r.dd_enable;
  assign o_cfg_constellation = (ctrl_r.constellation == 2'd3) ? CONST_64QAM :
      constellation_e'(ctrl_r.constellation);
  assign o_cfg_tap_cap = est_ctrl_r.tap_cap;
  assign o_cfg_iter_cap = est_ctrl_r.iter_cap;
  assign o_cfg_search_win = est_ctrl_r.search_win;
  assign o_cfg_thresh_start = tap_thresh_r.start;
  assign o_cfg_thresh_fall = tap_thresh_r.fall;
  assign o_cfg_lse_thresh = lse_thresh_r;
  assign o_cfg_dd_tap_thresh = dd_tap_thresh_r;
  assign o_cfg_dd_lse_thresh = dd_lse_thresh_r;
  assign o_cfg_fallback_level = fallback_r[15:0];
  assign o_cfg_dd_fallback_level = fallback_r[31:16];
  assign o_cfg_rel_min = dd_ctrl_r.rel_min;
  assign o_cfg_sweeps = dd_ctrl_r.sweeps;
  assign o_cfg_cfo_range = acq_ctrl_r.cfo_range;
  assign o_cfg_meas_symbols = acq_ctrl_r.meas_symbols;
  assign o_cfg_lock_thresh = lock_ctrl_r.thresh;
  assign o_cfg_lock_vote = lock_vote_r;
  assign o_cfg_lock_symbols = lock_ctrl_r.lock_symbols;
  assign o_cfg_loss_symbols = lock_ctrl_r.loss_symbols;
  assign o_cfg_cfo_kp = cfo_loop_r.kp_shift;
  assign o_cfg_cfo_ki = cfo_loop_r.ki_shift;
  assign o_cfg_sfo_kp = sfo_loop_r.kp_shift;
  assign o_cfg_sfo_ki = sfo_loop_r.ki_shift;
  assign o_cfg_margin = win_ctrl_r.margin;
  assign o_cfg_backoff = win_ctrl_r.backoff;
  assign o_cfg_ref_scale = scale_r[5:0];
  assign o_cfg_tps_sync = tps_sync_r[15:0];
  assign o_cfg_cp_count = table_size_r.cp_count;
  assign o_cfg_tps_count = table_size_r.tps_count;
  assign o_cfg_avg_shift = noise_ctrl_r[AVG_SHIFT_W-1:0];

  // Checks
`ifndef SYNTHESIS
  ap_pready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pready_r |=> !pready_r)
  else $error("vb_regs: pready held for two cycles");

  // The block closes its ports up to two cycles before this unit's reset
  // arrives, and a master may leave an access then, so the bus checks pause
  ap_response_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bus_open) pready_r |-> i_psel && i_penable)
  else $error("vb_regs: master left the access phase before pready");

  ap_stable_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bus_open) first |=> $stable(
      {i_paddr, i_pwrite, i_pstrb}
  ))
  else $error("vb_regs: APB request changed during the access phase");

  // The table request is taken in the setup phase
  ap_stable_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bus_open) setup |=> $stable(
      {i_paddr, i_pwrite, i_pstrb}
  ))
  else $error("vb_regs: APB request changed after the setup phase");

  ap_stable_setup_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bus_open)
    setup && i_pwrite |=> $stable(i_pwdata))
  else $error("vb_regs: write data changed after the setup phase");

  // A read leaves pwdata to the master, so only a write must hold it
  ap_stable_write_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bus_open) first && i_pwrite |=> $stable(
      i_pwdata
  ))
  else $error("vb_regs: write data changed during the access phase");

  ap_setup_before_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bus_open)
    i_psel && !i_penable |=> i_psel && i_penable)
  else $error("vb_regs: setup phase not followed by an access phase");

  ap_search_not_at_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_symbol_out |-> (i_search_done == '0))
  else $error("vb_regs: a search ended in the cycle a symbol left");

  ap_table_needs_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (table_wr || table_rd) |-> i_stopped)
  else $error("vb_regs: table access accepted while running");
`endif

endmodule

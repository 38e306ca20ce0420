// Register layouts and local widths of the APB register file
package vb_regs_pkg;
  import vb_pkg::*;

  localparam int WINDOW_W = 13;
  localparam int ACQ_STATE_W = 3;
  localparam int COEF_TAPS = 4;
  localparam int COEF_ROWS = TBL_COEF_WORDS / COEF_TAPS;
  localparam int COEF_ROW_ADDR_W = $clog2(COEF_ROWS);
  localparam int SNAP_INDEX_W = $clog2(TAP_MAX);
  localparam int SNAP_DELAY_W = 13;
  localparam int SNAP_VALUE_W = 16;
  localparam int TPS_WORDS = (TPS_MAX + 31) / 32;
  // Taps and iterations summed over the two searches of a symbol
  localparam int STAT_TAPS_W = TAP_W + 1;
  localparam int STAT_ITER_W = ITER_W + 1;

  // Field limits
  localparam int SEARCH_WIN_MAX = FFT_N_MAX;
  localparam int SWEEPS_MIN = 1;
  localparam int SWEEPS_MAX = 12;

  // Table windows
  typedef enum logic [2:0] {
    TABLE_SIGN   = 3'd0,
    TABLE_CP     = 3'd1,
    TABLE_TPS    = 3'd2,
    TABLE_COEF   = 3'd3,
    TABLE_KERNEL = 3'd4,
    TABLE_GAIN   = 3'd5
  } table_e;

  typedef struct packed {
    logic [19:0] reserved;
    logic [1:0]  constellation;
    logic        dd_enable;
    logic        est_mode;
    logic [1:0]  reserved_guard;
    logic [1:0]  guard;
    logic        force_guard;
    logic        mode;
    logic        force_mode;
    logic        enable;
  } ctrl_t;

  typedef struct packed {
    logic [1:0]              reserved_win;
    logic [SEARCH_WIN_W-1:0] search_win;
    logic [1:0]              reserved_iter;
    logic [ITER_W-1:0]       iter_cap;
    logic [1:0]              reserved_tap;
    logic [TAP_W-1:0]        tap_cap;
  } est_ctrl_t;

  typedef struct packed {
    logic [15:0] fall;
    logic [15:0] start;
  } tap_thresh_t;

  typedef struct packed {
    logic                   reserved_iter_peak;
    logic [STAT_ITER_W-1:0] iter_peak;
    logic                   reserved_taps_peak;
    logic [STAT_TAPS_W-1:0] taps_peak;
    logic                   reserved_iter;
    logic [STAT_ITER_W-1:0] iterations;
    logic                   reserved_taps;
    logic [STAT_TAPS_W-1:0] taps;
  } tap_stat_t;

  typedef struct packed {
    logic [19:0] reserved;
    logic [3:0]  sweeps;
    logic [7:0]  rel_min;
  } dd_ctrl_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  meas_symbols;
    logic [3:0]  reserved_range;
    logic [3:0]  cfo_range;
  } acq_ctrl_t;

  typedef struct packed {
    logic [7:0]  loss_symbols;
    logic [7:0]  lock_symbols;
    logic [15:0] thresh;
  } lock_ctrl_t;

  typedef struct packed {
    logic [18:0] reserved;
    logic [4:0]  ki_shift;
    logic [2:0]  reserved_kp;
    logic [4:0]  kp_shift;
  } loop_ctrl_t;

  typedef struct packed {
    logic [3:0]  reserved;
    logic [11:0] backoff;
    logic [3:0]  reserved_margin;
    logic [11:0] margin;
  } win_ctrl_t;

  typedef struct packed {
    logic [8:0]             reserved;
    logic [TPS_COUNT_W-1:0] tps_count;
    logic [7:0]             reserved_cp;
    logic [CP_COUNT_W-1:0]  cp_count;
  } table_size_t;

  // Writable bits of each read-write register
  localparam logic [31:0] CTRL_MASK = 32'h0000_0F3F;
  localparam logic [31:0] EST_CTRL_MASK = 32'h3FFF_3F3F;
  localparam logic [31:0] DD_CTRL_MASK = 32'h0000_0FFF;
  localparam logic [31:0] ACQ_CTRL_MASK = 32'h0000_FF0F;
  localparam logic [31:0] LOOP_CTRL_MASK = 32'h0000_1F1F;
  localparam logic [31:0] WIN_CTRL_MASK = 32'h0FFF_0FFF;
  localparam logic [31:0] SCALE_MASK = 32'h0000_003F;
  localparam logic [31:0] TPS_SYNC_MASK = 32'h0000_FFFF;
  localparam logic [31:0] TABLE_SIZE_MASK = 32'h007F_00FF;
  localparam logic [31:0] NOISE_CTRL_MASK = 32'h0000_000F;
  localparam logic [31:0] IRQ_MASK = 32'h0000_0007;

  // Reset values
  localparam logic [31:0] EST_CTRL_RESET = 32'h2000_3000;
  localparam logic [31:0] DD_CTRL_RESET = 32'h0000_0100;
  localparam logic [31:0] ACQ_CTRL_RESET = 32'h0000_0408;
  localparam logic [31:0] LOCK_CTRL_RESET = 32'h0804_0A00;
  localparam logic [31:0] LOCK_VOTE_RESET = 32'h0000_0007;
  localparam logic [31:0] CFO_LOOP_RESET = 32'h0000_0804;
  localparam logic [31:0] SFO_LOOP_RESET = 32'h0000_0A06;
  localparam logic [31:0] WIN_CTRL_RESET = 32'h0010_0010;
  localparam logic [31:0] TPS_SYNC_RESET = 32'h0000_35EE;
  localparam logic [31:0] NOISE_CTRL_RESET = 32'h0000_0004;
  localparam logic [31:0] FALLBACK_RESET = 32'h0000_0000;

endpackage

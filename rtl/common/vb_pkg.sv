// Shared widths, types and register map of Vyborg-OFDM
package vb_pkg;

  // Build limits
  localparam int MAX_BRANCHES = 2;
  localparam int FFT_LOG2_MAX = 13;
  localparam int FFT_N_MAX = 1 << FFT_LOG2_MAX;
  localparam int FFT_LOG2_2K = 11;
  localparam int GROUP_W = FFT_LOG2_MAX - 2;

  // Sample, mantissa and output widths
  localparam int SAMPLE_W = 12;
  localparam int MANT_W = 18;
  localparam int EXP_W = 6;
  localparam int EST_EXP_W = 7;
  localparam int OUT_W = 12;
  localparam int REL_W = 8;
  localparam int COEF_W = 16;
  localparam int PHASE_W = 24;

  // Frame structure from the standard
  localparam int CARRIERS_2K = 1705;
  localparam int CARRIERS_8K = 6817;
  localparam int DATA_CARRIERS_2K = 1512;
  localparam int DATA_CARRIERS_8K = 6048;
  localparam int GRID_2K = 569;
  localparam int GRID_8K = 2273;
  localparam int SP_SPACING = 12;
  localparam int SP_STEP = 3;
  localparam int SP_PHASES = 4;
  localparam int GRID_STEP = 3;
  localparam int SYMBOLS_PER_FRAME = 68;
  localparam int CP_MAX = 177;
  localparam int TPS_MAX = 68;
  localparam int CARRIER_W = 13;
  localparam int GRID_W = 12;
  localparam int SIGN_WORDS = (CARRIERS_8K + 31) / 32;
  localparam int CP_COUNT_W = $clog2(CP_MAX + 1);
  localparam int TPS_COUNT_W = $clog2(TPS_MAX + 1);
  localparam int SIGN_ADDR_W = $clog2(SIGN_WORDS);

  // Estimator limits
  localparam int TAP_MAX = 32;
  localparam int ITER_MAX = 48;
  localparam int TAP_W = 6;
  localparam int ITER_W = 6;
  localparam int KERNEL_HALF = 16;

  // Tags
  localparam int TAG_W = 16;
  localparam int EPOCH_W = 4;
  localparam int SYM_IN_FRAME_W = 7;
  localparam int FRAME_CNT_W = 8;

  // Measurements passed between units
  localparam int CORR_W = 32;
  localparam int METRIC_W = 32;
  localparam int ANGLE_W = 16;
  // Timing ramp across the band, 2^-28 of a turn per carrier
  localparam int RAMP_W = 28;
  localparam int SFO_W = 32;
  localparam int CFO_RANGE_MAX = 8;
  localparam int CFO_OFFSETS = 2 * CFO_RANGE_MAX + 1;

  // Status and statistics
  localparam int SAT_COUNT_W = 16;
  localparam int MER_W = 16;
  localparam int AVG_SHIFT_W = 4;
  localparam int OCC_W = 24;
  localparam int SEARCH_WIN_W = 14;
  localparam int TAU_W = 14;

  typedef enum logic {
    MODE_2K = 1'b0,
    MODE_8K = 1'b1
  } fft_mode_e;

  typedef enum logic [1:0] {
    GUARD_1_32 = 2'd0,
    GUARD_1_16 = 2'd1,
    GUARD_1_8  = 2'd2,
    GUARD_1_4  = 2'd3
  } guard_e;

  typedef enum logic {
    EST_2D = 1'b0,
    EST_1D = 1'b1
  } est_mode_e;

  typedef enum logic [1:0] {
    CONST_QPSK  = 2'd0,
    CONST_16QAM = 2'd1,
    CONST_64QAM = 2'd2
  } constellation_e;

  typedef enum logic [1:0] {
    CARRIER_DATA = 2'd0,
    CARRIER_SP   = 2'd1,
    CARRIER_CP   = 2'd2,
    CARRIER_TPS  = 2'd3
  } carrier_kind_e;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cplx12_t;

  typedef struct packed {
    logic signed [MANT_W-1:0] im;
    logic signed [MANT_W-1:0] re;
  } cplx18_t;

  localparam int CPLX18_W = $bits(cplx18_t);

  typedef struct packed {
    logic signed [CORR_W-1:0] im;
    logic signed [CORR_W-1:0] re;
  } corr_t;

  // Coherent pilot correlation of one class
  localparam int COHERENT_W = 33;

  typedef struct packed {
    logic signed [COHERENT_W-1:0] im;
    logic signed [COHERENT_W-1:0] re;
  } coherent_t;

  // Symbol descriptor, one per captured window
  typedef struct packed {
    logic [TAG_W-1:0]          tag;
    logic [EPOCH_W-1:0]        epoch;
    logic [1:0]                pilot_phase;
    logic [FFT_LOG2_MAX-1:0]   win_offset;
    fft_mode_e                 mode;
    guard_e                    guard;
    logic                      frame_sync;
    logic [SYM_IN_FRAME_W-1:0] sym_in_frame;
    logic [FRAME_CNT_W-1:0]    frame_cnt;
  } sym_desc_t;

  // Transform-memory client port: four consecutive natural-order indices per beat
  localparam int TM_RD_LAT = 3;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  set;
    logic [GROUP_W-1:0]    group;
    cplx18_t [3:0]         wdata;
  } tm_req_t;

  typedef struct packed {
    logic          valid;
    cplx18_t [3:0] rdata;
  } tm_rsp_t;

  // Pilot on the third-carrier grid, from extraction to the pilot store
  typedef struct packed {
    logic [GRID_W-1:0] grid;
    logic              scattered;
    logic              continual;
    cplx18_t           value;
  } grid_pilot_t;

  // Grid value towards frequency interpolation
  typedef struct packed {
    logic [GRID_W-1:0] grid;
    logic              own_pilot;
    logic              valid;
    cplx18_t           value;
  } grid_value_t;

  // Output carrier
  typedef struct packed {
    logic [REL_W-1:0]         reliability;
    logic signed [OUT_W-1:0]  q;
    logic signed [OUT_W-1:0]  i;
  } out_carrier_t;

  typedef struct packed {
    logic [FRAME_CNT_W-1:0]    frame_cnt;
    logic [SYM_IN_FRAME_W-1:0] sym_in_frame;
    logic                      frame_sync;
    logic [TAG_W-1:0]          tag;
  } out_user_t;

  // APB map
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  localparam logic [15:0] REG_ID          = 16'h0000;
  localparam logic [15:0] REG_BUILD       = 16'h0004;
  localparam logic [15:0] REG_VERSION     = 16'h0008;
  localparam logic [15:0] REG_CTRL        = 16'h0010;
  localparam logic [15:0] REG_STATUS      = 16'h0014;
  localparam logic [15:0] REG_IRQ_STATUS  = 16'h0018;
  localparam logic [15:0] REG_IRQ_ENABLE  = 16'h001C;
  localparam logic [15:0] REG_EST_CTRL    = 16'h0020;
  localparam logic [15:0] REG_TAP_THRESH  = 16'h0024;
  localparam logic [15:0] REG_LSE_THRESH  = 16'h0028;
  localparam logic [15:0] REG_DD_CTRL     = 16'h002C;
  localparam logic [15:0] REG_ACQ_CTRL    = 16'h0030;
  localparam logic [15:0] REG_LOCK_CTRL   = 16'h0034;
  localparam logic [15:0] REG_CFO_LOOP    = 16'h0038;
  localparam logic [15:0] REG_SFO_LOOP    = 16'h003C;
  localparam logic [15:0] REG_WIN_CTRL    = 16'h0040;
  localparam logic [15:0] REG_SCALE       = 16'h0044;
  localparam logic [15:0] REG_TPS_SYNC    = 16'h0048;
  localparam logic [15:0] REG_TABLE_SIZE  = 16'h004C;
  localparam logic [15:0] REG_NOISE_CTRL  = 16'h0050;
  localparam logic [15:0] REG_DD_TAP_THRESH = 16'h0054;
  localparam logic [15:0] REG_DD_LSE_THRESH = 16'h0058;
  localparam logic [15:0] REG_FALLBACK    = 16'h005C;
  localparam logic [15:0] REG_TPS_BITS0   = 16'h0060;
  localparam logic [15:0] REG_TPS_BITS1   = 16'h0064;
  localparam logic [15:0] REG_TPS_BITS2   = 16'h0068;
  localparam logic [15:0] REG_TPS_MASK0   = 16'h006C;
  localparam logic [15:0] REG_TPS_MASK1   = 16'h0070;
  localparam logic [15:0] REG_TPS_MASK2   = 16'h0074;
  localparam logic [15:0] REG_FRAME       = 16'h0078;
  localparam logic [15:0] REG_MER         = 16'h0080;
  localparam logic [15:0] REG_OCC_LAST    = 16'h0084;
  localparam logic [15:0] REG_OCC_PEAK    = 16'h0088;
  localparam logic [15:0] REG_LOCK_VOTE   = 16'h008C;
  localparam logic [15:0] REG_CNT_SYMBOLS = 16'h0090;
  localparam logic [15:0] REG_CNT_DROP    = 16'h0094;
  localparam logic [15:0] REG_CNT_SLIP    = 16'h0098;
  localparam logic [15:0] REG_CNT_SAT     = 16'h009C;
  localparam logic [15:0] REG_CNT_LOSS    = 16'h00A0;
  localparam logic [15:0] REG_CNT_CLEAR   = 16'h00A4;
  localparam logic [15:0] REG_TAP_STAT0   = 16'h00A8;
  localparam logic [15:0] REG_TAP_STAT1   = 16'h00AC;
  localparam logic [15:0] REG_CFO         = 16'h00B0;
  localparam logic [15:0] REG_SFO         = 16'h00B4;
  localparam logic [15:0] REG_WINDOW      = 16'h00B8;
  localparam logic [15:0] REG_TAU_C       = 16'h00BC;
  localparam logic [15:0] REG_SNAP_CTRL   = 16'h00C0;
  localparam logic [15:0] REG_SNAP_INFO0  = 16'h00C4;
  localparam logic [15:0] REG_SNAP_INFO1  = 16'h00C8;
  localparam logic [15:0] REG_CNT_FALLBACK = 16'h00CC;
  localparam logic [15:0] REG_CNT_ALIAS = 16'h00D0;
  localparam logic [15:0] REG_CNT_ALIAS_WIN = 16'h00D4;

  // Table windows, each a base and a word count
  localparam logic [15:0] TBL_SIGN_BASE   = 16'h1000;
  localparam int          TBL_SIGN_WORDS  = SIGN_WORDS;
  localparam logic [15:0] TBL_CP_BASE     = 16'h1400;
  localparam int          TBL_CP_WORDS    = CP_MAX;
  localparam logic [15:0] TBL_TPS_BASE    = 16'h1800;
  localparam int          TBL_TPS_WORDS   = TPS_MAX;
  localparam logic [15:0] TBL_COEF_BASE   = 16'h1C00;
  localparam int          TBL_COEF_WORDS  = 256;
  localparam logic [15:0] TBL_KERNEL_BASE = 16'h2000;
  localparam int          TBL_KERNEL_WORDS = 2 * KERNEL_HALF + 1;
  localparam logic [15:0] TBL_GAIN_BASE   = 16'h2400;
  localparam int          TBL_GAIN_WORDS  = 64;
  localparam int          TBL_GAIN_W      = 16;
  localparam logic [15:0] TBL_SNAP_BASE   = 16'h3000;
  localparam int          TBL_SNAP_STRIDE = 256;
  localparam int          TBL_SNAP_WORDS  = 2 * TAP_MAX;

  localparam logic [31:0] ID_VALUE = 32'h5642_4F46;

  // Release 1.0, major in 15:8 and minor in 7:0
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd0;

  // Interrupt bits
  localparam int IRQ_LOCK_LOSS = 0;
  localparam int IRQ_SYM_DROP  = 1;
  localparam int IRQ_TPS_READY = 2;
  localparam int IRQ_W = 3;

endpackage

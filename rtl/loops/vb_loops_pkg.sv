// Metric widths and acquisition states of the loops
package vb_loops_pkg;

  localparam int TPS_BITS = 68;

  // Discriminator gains by guard interval (1/32, 1/16, 1/8, 1/4). The carrier
  // gain is 256 N / (N + G). The slope gain is 2^22 N / ((N + G) D), where D
  // is the centroid distance of the slope metric (763 carriers in 2K, 3,447 in
  // 8K), so that a slope angle times the gain, shifted down by 8, is the rate
  // offset in 2^-30.
  localparam int GAIN_W = 13;
  localparam int SLOPE_SHIFT = 8;
  localparam logic [3:0][GAIN_W-1:0] CFO_GAIN = {13'd205, 13'd228, 13'd241, 13'd248};
  localparam logic [3:0][GAIN_W-1:0] SLOPE_GAIN_2K = {13'd4398, 13'd4886, 13'd5174, 13'd5331};
  localparam logic [3:0][GAIN_W-1:0] SLOPE_GAIN_8K = {13'd973, 13'd1082, 13'd1145, 13'd1180};

  // Span of the grid search, N/3 rounded up, as the tap estimator scans it
  localparam int GRID_SPAN_2K = 683;
  localparam int GRID_SPAN_8K = 2731;

  // Alias trial: taps this close to the latest one move with it, and the
  // span offset of the first moved tap
  localparam int ALIAS_NEAR = 15;
  localparam int ALIAS_FROM_W = 12;
  // The sampling loop and the timing ramp take a slope only where the continual
  // pilots agree within 7/8 of their power (16 Q > 7 P over the included branches)
  // and the rate it reads, the slope times its gain, stays within +-2^24 before
  // the shift by SLOPE_SHIFT (about 61 ppm)
  localparam int SLOPE_QUALITY_NUM = 7;
  localparam int SLOPE_QUALITY_SHIFT = 4;
  localparam int SLOPE_RATE_LOG2 = 24;
  // Timing-ramp step per slope angle, round(2^20 / D), used as (a * INV_D + 128) >> 8
  localparam int INV_D_W = 11;
  localparam int RAMP_SHIFT = 8;
  localparam logic [INV_D_W-1:0] INV_D_2K = 11'd1374;
  localparam logic [INV_D_W-1:0] INV_D_8K = 11'd304;
  // The trusted slope of the ramp keeps 3 bits below the angle LSB and follows
  // the slopes that the sampling loop takes with a weight of 1/8
  localparam int TRUST_SHIFT = 3;

  // Measured symbols allowed from detection to tracking
  localparam int ACQ_SYMBOLS_MAX = 32;

  typedef enum logic [2:0] {
    ACQ_COLD   = 3'd0,
    ACQ_DETECT = 3'd1,
    ACQ_ALIGN  = 3'd2,
    ACQ_ICFO   = 3'd3,
    ACQ_PHASE  = 3'd4,
    ACQ_SFO    = 3'd5,
    ACQ_TRACK  = 3'd6
  } acq_state_e;

endpackage

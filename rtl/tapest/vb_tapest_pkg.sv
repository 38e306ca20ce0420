// Widths, types and arithmetic helpers of the tap estimator
package vb_tapest_pkg;
  import vb_pkg::*;

  localparam int DELAY_W = FFT_LOG2_MAX;
  localparam int SPAN_W = FFT_LOG2_MAX + 1;
  localparam int MAG_W = MANT_W;
  localparam int THRESH_W = 16;
  localparam int LSE_W = 49;
  localparam int DELTA_W = 44;
  localparam int RECIP_W = 20;
  // Tap values sit at half the CIR's LS scale, so that a full-scale peak
  // times N/K cannot saturate. The reciprocal is 2^33 / centre and the kernel
  // share of a tap shifts by one less than the kernel's 2^16.
  localparam int RECIP_LOG2 = 33;
  localparam int SHARE_SHIFT = 15;
  localparam int KERNEL_W = MANT_W;
  localparam int KERNEL_WORDS = 2 * KERNEL_HALF + 1;
  localparam int GAIN_W = 16;
  localparam int GAIN_WORDS = 64;
  localparam int GAIN_INDEX_W = 6;
  localparam int HIST_MAX = ITER_MAX;
  localparam int HIST_INDEX_W = $clog2(HIST_MAX);
  localparam int TAP_INDEX_W = $clog2(TAP_MAX);
  // Groups that hold the kernel around a delay at any lane, nine for 33 words
  localparam int UPDATE_GROUPS = (2 * KERNEL_HALF + 7) / 4;
  localparam int UPDATE_LANES = 4 * UPDATE_GROUPS;
  localparam int UPDATE_INDEX_W = $clog2(UPDATE_LANES);
  localparam int SPAN_GRID_8K = 2731;
  localparam int SPAN_GRID_2K = 683;
  localparam int GAIN_SHIFT_8K = 5;
  localparam int GAIN_SHIFT_2K = 3;
  localparam int BOUND_W = MAG_W + TAP_W;
  // Thresholds are on the carrier scale, in units of 2^8 for START and 2^32 for LSE_THRESH
  localparam int THRESH_SHIFT = 8;
  localparam int LSE_SHIFT = 32;
  localparam int LSE_THRESH_W = 32;
  localparam int LSE_LIMIT_W = LSE_W + 1;
  // Fallback levels count 2^32 on the carrier scale in 2K and 2^36 in 8K, the
  // same share of a unit channel's energy in both sizes
  localparam int FALLBACK_W = 16;
  localparam int FALLBACK_SHIFT_2K = 32;
  localparam int FALLBACK_SHIFT_8K = 36;

  // Reach of the own-pilot interpolation, N/64
  localparam int REACH_2K = 32;
  localparam int REACH_8K = 128;

  localparam logic signed [MANT_W-1:0] MANT_POS_MAX = MANT_W'((1 << (MANT_W - 1)) - 1);

  typedef enum logic [1:0] {
    STOP_NONE  = 2'd0,
    STOP_TAPS  = 2'd1,
    STOP_LSE   = 2'd2,
    STOP_ITERS = 2'd3
  } stop_e;

  typedef struct packed {
    logic [DELAY_W-1:0] delay;
    cplx18_t            value;
  } tap_t;

  // Symbol that the held list was searched on
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [EPOCH_W-1:0]      epoch;
    logic [FFT_LOG2_MAX-1:0] win_offset;
    fft_mode_e               mode;
    guard_e                  guard;
  } list_tag_t;

  // A descriptor carries more than the tag needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic list_tag_t tag_of(input sym_desc_t desc);
    list_tag_t list_tag;
    list_tag.tag = desc.tag;
    list_tag.epoch = desc.epoch;
    list_tag.win_offset = desc.win_offset;
    list_tag.mode = desc.mode;
    list_tag.guard = desc.guard;
    return list_tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Saturate a wide signed value to the symmetric 18-bit range
  function automatic logic signed [MANT_W-1:0] sat18(input logic signed [47:0] value);
    if (value > 48'(MANT_POS_MAX)) return MANT_POS_MAX;
    if (value < -48'(MANT_POS_MAX)) return -MANT_POS_MAX;
    return value[MANT_W-1:0];
  endfunction

  // Round half up and shift right
  function automatic logic signed [47:0] round_shift(input logic signed [47:0] value,
                                                     input int shift);
    return (value + (48'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic [MANT_W-1:0] abs18(input logic signed [MANT_W-1:0] value);
    return value[MANT_W-1] ? MANT_W'(-value) : MANT_W'(value);
  endfunction

  // max + min/2 of two magnitudes, one 18-bit result
  function automatic logic [MAG_W-1:0] mag_measure(input logic [MANT_W-1:0] abs_re,
                                                   input logic [MANT_W-1:0] abs_im);
    logic [MANT_W-1:0] larger;
    logic [MANT_W-1:0] smaller;
    larger  = (abs_re >= abs_im) ? abs_re : abs_im;
    smaller = (abs_re >= abs_im) ? abs_im : abs_re;
    return larger + (smaller >> 1);
  endfunction

  // Smallest measure m with m * 2^exponent >= level * 2^THRESH_SHIFT. The
  // measure never exceeds 196,608, so a saturated 2^18 - 1 admits nothing.
  function automatic logic [MAG_W-1:0] mantissa_threshold(input logic [THRESH_W-1:0] level,
                                                          input logic signed [EXP_W-1:0] exponent);
    logic signed [EXP_W+1:0] shift;
    logic [THRESH_W+MAG_W-1:0] wide;
    logic [THRESH_W-1:0] dropped;
    logic [THRESH_W-1:0] quotient;
    shift = (EXP_W + 2)'(THRESH_SHIFT) - (EXP_W + 2)'(exponent);
    if (level == '0) return '0;
    if (shift >= 0) begin
      if (shift >= (EXP_W + 2)'(MAG_W)) return '1;
      wide = (THRESH_W + MAG_W)'(level) << shift;
      return (wide > (THRESH_W + MAG_W)'({MAG_W{1'b1}})) ? '1 : wide[MAG_W-1:0];
    end
    if (-shift >= (EXP_W + 2)'(THRESH_W)) return MAG_W'(1);
    quotient = level >> (-shift);
    dropped  = level & ~({THRESH_W{1'b1}} << (-shift));
    return MAG_W'(quotient) + MAG_W'(dropped != '0);
  endfunction

  // Smallest LSE that does not stop the search, LSE * 2^(2 exponent) >= level * 2^LSE_SHIFT.
  // A limit of 2^LSE_W stops every search because the LSE has LSE_W bits.
  function automatic logic [LSE_LIMIT_W-1:0] lse_limit(input logic [LSE_THRESH_W-1:0] level,
                                                       input logic signed [EXP_W-1:0] exponent);
    logic signed [EXP_W+2:0] shift;
    logic [LSE_THRESH_W+LSE_W-1:0] wide;
    logic [LSE_THRESH_W-1:0] dropped;
    logic [LSE_THRESH_W-1:0] quotient;
    shift = (EXP_W + 3)'(LSE_SHIFT) - ((EXP_W + 3)'(exponent) <<< 1);
    if (level == '0) return '0;
    if (shift >= 0) begin
      if (shift >= (EXP_W + 3)'(LSE_W)) return LSE_LIMIT_W'(1) << LSE_W;
      wide = (LSE_THRESH_W + LSE_W)'(level) << shift;
      return (wide >= ((LSE_THRESH_W + LSE_W)'(1) << LSE_W)) ? LSE_LIMIT_W'(1) << LSE_W :
                                                                LSE_LIMIT_W'(wide);
    end
    if (-shift >= (EXP_W + 3)'(LSE_THRESH_W)) return LSE_LIMIT_W'(1);
    quotient = level >> (-shift);
    dropped  = level & ~({LSE_THRESH_W{1'b1}} << (-shift));
    return LSE_LIMIT_W'(quotient) + LSE_LIMIT_W'(dropped != '0);
  endfunction

  // Smallest LSE at which a search falls back, LSE * 2^(2 exponent) >= level * 2^unit. A
  // limit of 2^LSE_W is never reached.
  function automatic logic [LSE_LIMIT_W-1:0] fallback_limit(input logic [FALLBACK_W-1:0] level,
                                                            input logic signed [EXP_W-1:0] exponent,
                                                            input fft_mode_e mode);
    logic signed [EXP_W+2:0] shift;
    logic [FALLBACK_W+LSE_W-1:0] wide;
    logic [FALLBACK_W-1:0] dropped;
    logic [FALLBACK_W-1:0] quotient;
    shift = (EXP_W + 3)'((mode == MODE_8K) ? FALLBACK_SHIFT_8K : FALLBACK_SHIFT_2K) -
        ((EXP_W + 3)'(exponent) <<< 1);
    if (level == '0) return '0;
    if (shift >= 0) begin
      if (shift >= (EXP_W + 3)'(LSE_W)) return LSE_LIMIT_W'(1) << LSE_W;
      wide = (FALLBACK_W + LSE_W)'(level) << shift;
      return (wide >= ((FALLBACK_W + LSE_W)'(1) << LSE_W)) ? LSE_LIMIT_W'(1) << LSE_W :
                                                              LSE_LIMIT_W'(wide);
    end
    if (-shift >= (EXP_W + 3)'(FALLBACK_W)) return LSE_LIMIT_W'(1);
    quotient = level >> (-shift);
    dropped  = level & ~({FALLBACK_W{1'b1}} << (-shift));
    return LSE_LIMIT_W'(quotient) + LSE_LIMIT_W'(dropped != '0);
  endfunction

endpackage

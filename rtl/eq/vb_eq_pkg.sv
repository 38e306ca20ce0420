// Widths and constants of the equalizer
package vb_eq_pkg;
  import vb_pkg::*;

  // Datapath widths
  localparam int MANTISSA_W = 16;
  localparam int RECIP_W = 17;
  localparam int WEIGHT_W = 17;
  localparam int WEIGHT_ONE = 1 << 16;
  localparam int DEN_W = 37;
  localparam int NUM_W = 38;
  localparam int NORM_NUM_W = 20;
  localparam int LOG_W = 16;
  localparam int LEVEL_W = 11;
  localparam int ERROR_W = OUT_W + 1;
  localparam int POWER_W = 40;
  localparam int BRANCH_NOISE_W = 36;
  localparam int NOISE_W = 48;

  // Datapath latencies from carrier in to output FIFO and to the error powers
  localparam int DP_OUT_LAT = 15;
  localparam int DP_STAT_LAT = 20;

  // Gains of the log-domain results, 2 LSB per dB and 16 LSB per dB over 256 LSB per octave
  localparam int REL_GAIN = 1541;
  localparam int MER_GAIN = 12330;
  localparam int LOG_ONE = 256;

  // Noise per carrier from a symbol sum, log2 of the data-carrier count times 256
  localparam int LOG_COUNT_8K = 3216;
  localparam int LOG_COUNT_2K = 2704;

  // Combined noise before the first estimate, 2^20 per carrier
  localparam int LOG_NOISE_INIT = 20 * LOG_ONE;

  // Constellation points on the output scale, a unit amplitude reading 512
  localparam int QPSK_LEVEL = 362;
  localparam int QAM16_LEVEL1 = 162;
  localparam int QAM16_LEVEL3 = 486;
  localparam int QAM16_EDGE2 = 324;
  localparam int QAM64_LEVEL1 = 79;
  localparam int QAM64_LEVEL3 = 237;
  localparam int QAM64_LEVEL5 = 395;
  localparam int QAM64_LEVEL7 = 553;
  localparam int QAM64_EDGE2 = 158;
  localparam int QAM64_EDGE4 = 316;
  localparam int QAM64_EDGE6 = 474;

  typedef struct packed {
    logic signed [OUT_W-1:0] im;
    logic signed [OUT_W-1:0] re;
  } cplx_out_t;

endpackage

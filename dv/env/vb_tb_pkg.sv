// Testbench transmitter, channel and transform model
package vb_tb_pkg;
  import vb_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int FRAMES_PER_SUPERFRAME = 4;
  localparam int SUPERFRAME_SYMBOLS = SYMBOLS_PER_FRAME * FRAMES_PER_SUPERFRAME;
  localparam real PILOT_AMPLITUDE = 4.0 / 3.0;
  localparam longint LCG_MULTIPLIER = 64'd1103515245;
  localparam longint LCG_INCREMENT = 64'd12345;
  localparam longint LCG_MASK = 64'h7FFF_FFFF;
  localparam int TPS_BCH_GENERATOR = 'h4377;

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  `include "vb_fft_model.svh"
  `include "vb_tx.svh"
  `include "vb_channel.svh"
  `include "vb_ramp_channel.svh"
  `include "vb_source.svh"

endpackage

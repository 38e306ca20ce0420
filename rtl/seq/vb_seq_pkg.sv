// Job-list steps and tap-estimator operations of the symbol sequencer
package vb_seq_pkg;

  localparam int DELAY_SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int DD_CTRL_W = 12;
  // Decision error of an equalizer job, the equalizer's error power sum
  localparam int DEC_ERR_W = 40;

  typedef enum logic [4:0] {
    STEP_IDLE,
    STEP_FFT_FIRST,
    STEP_MEAS,
    STEP_MEAS_ACK,
    STEP_EXT_PILOT,
    STEP_INTERP,
    STEP_IFFT_GRID,
    STEP_SEARCH_GRID,
    STEP_VALUES_GRID,
    STEP_VALUES_1D,
    STEP_WRITE_GRID,
    STEP_FFT_H1,
    STEP_REINTERP,
    STEP_EQ_FIRST,
    STEP_IFFT_DD,
    STEP_SEARCH_DD,
    STEP_VALUES_DD,
    STEP_WRITE_DD,
    STEP_FFT_H2,
    STEP_REINTERP_DD,
    STEP_EQ_OUT,
    STEP_FFT_SECOND,
    STEP_EXT_DATA,
    STEP_TRIAL_WRITE,
    STEP_TRIAL_FFT,
    STEP_TRIAL_EQ
  } seq_step_e;

  typedef enum logic [1:0] {
    TAP_OP_SEARCH_GRID = 2'd0,
    TAP_OP_SEARCH_FULL = 2'd1,
    TAP_OP_VALUES      = 2'd2,
    TAP_OP_WRITE       = 2'd3
  } tap_op_e;

  // Transform-memory clients, one request port each per branch
  localparam int CLIENT_PILOT = 0;
  localparam int CLIENT_FINT = 1;
  localparam int CLIENT_TAPEST = 2;
  localparam int CLIENT_DD = 3;
  localparam int CLIENT_EQ = 4;
  localparam int NUM_CLIENTS = 5;

endpackage

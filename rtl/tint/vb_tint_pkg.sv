// Types shared by the pilot store, time interpolation and frequency interpolation
package vb_tint_pkg;
  import vb_pkg::*;

  /* verilator lint_off UNUSEDPARAM */
  // The time and frequency interpolation builds each use part of this package

  localparam int SLOT_COUNT = 4;
  localparam int SLOT_W = 2;
  localparam int CP_INDEX_W = $clog2(CP_MAX);
  localparam int ROTATE_LATENCY = 5;
  localparam int COEF_ROWS = 64;
  localparam int COEF_ROW_W = $clog2(COEF_ROWS);

  // Centre carrier (bin 0) of each mode
  localparam int CENTRE_2K = (CARRIERS_2K - 1) / 2;
  localparam int CENTRE_8K = (CARRIERS_8K - 1) / 2;

  // Descriptor of a symbol held in one pilot-store slot
  typedef struct packed {
    logic                    present;
    logic [TAG_W-1:0]        tag;
    logic [EPOCH_W-1:0]      epoch;
    logic [1:0]              pilot_phase;
    logic [FFT_LOG2_MAX-1:0] win_offset;
  } slot_desc_t;

  // One grid position of one slot
  typedef struct packed {
    logic    valid;
    cplx18_t value;
  } slot_entry_t;

  localparam int SLOT_ENTRY_W = $bits(slot_entry_t);

  // Latest scattered pilot of one grid position
  typedef struct packed {
    logic                    valid;
    logic [TAG_W-1:0]        tag;
    logic [EPOCH_W-1:0]      epoch;
    logic [FFT_LOG2_MAX-1:0] win_offset;
    cplx18_t                 value;
  } latest_sp_t;

  localparam int LATEST_W = $bits(latest_sp_t);

  // How a pseudo-pilot of a neighbouring slot is formed
  typedef enum logic [1:0] {
    FILL_INTERP = 2'd0,
    FILL_LATER = 2'd1,
    FILL_EARLIER = 2'd2,
    FILL_NONE = 2'd3
  } fill_kind_e;

  // Rotation angle index (units of 2 pi / 8192) for bin times delay
  function automatic logic [FFT_LOG2_MAX-1:0] rotation_index(
      input fft_mode_e mode, input logic [FFT_LOG2_MAX-1:0] product);
    if (mode == MODE_8K) begin
      return product;
    end else begin
      return {product[FFT_LOG2_2K-1:0], 2'b00};
    end
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage

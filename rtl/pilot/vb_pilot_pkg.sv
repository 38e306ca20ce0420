// Widths and records of the pilot unit
package vb_pilot_pkg;

  import vb_pkg::*;

  // Job parameters and tables
  localparam int SCALE_W = 6;
  localparam int SHIFT_W = 6;
  localparam int SHIFT_MIN = -24;
  localparam int SHIFT_MAX = 18;
  localparam int KREL_W = 14;

  // Measurement results
  localparam int Z_W = 24;
  localparam int Z_SHIFT = 13;
  localparam int ENERGY_W = 32;
  localparam int SLOPE_IN_W = 16;

  // Previous-symbol store, sized for every table the registers accept: each
  // continual pilot with the carriers within the offset range on either side,
  // and the TPS carriers. Ranks from PREV_SPACING on are kept in flops.
  localparam int PREV_DEPTH = CP_MAX * (2 * CFO_RANGE_MAX + 1) + TPS_MAX;
  localparam int PREV_SPACING = 3072;
  localparam int PREV_ADDR_W = $clog2(PREV_DEPTH);

  // Carrier attributes carried down the pipeline
  typedef struct packed {
    logic [CARRIER_W-1:0]     carrier;
    logic [GRID_W-1:0]        grid;
    logic                     on_grid;
    logic [1:0]               lane;
    logic                     fresh;
    logic [1:0]               offset_class;
    logic                     continual;
    logic                     tps;
    logic                     scattered;
    logic                     in_store;
    logic [PREV_ADDR_W-1:0]   rank;
    logic signed [KREL_W-1:0] relative;
    logic [ANGLE_W-1:0]       ramp;
    logic                     sign;
    logic                     last;
  } carrier_tag_t;

  // One extracted carrier waiting for the output streams
  typedef struct packed {
    cplx18_t           data;
    cplx18_t           ls;
    logic [GRID_W-1:0] grid;
    logic              scattered;
    logic              continual;
    logic              pilot;
    logic              send_data;
    logic              last;
  } ext_record_t;

endpackage

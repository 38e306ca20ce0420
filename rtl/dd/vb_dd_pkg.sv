// Widths, selection codes and the reciprocal table of the decision-directed unit
package vb_dd_pkg;

  import vb_pkg::*;

  localparam int INDEX_W = 4;
  localparam int RECIP_W = 17;
  localparam int SHIFT_W = 3;
  localparam int SHIFT_BASE = 15;
  localparam int PRODUCT_W = 22;
  localparam int PILOT_W = 20;
  localparam int WIDE_W = PRODUCT_W + RECIP_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(CARRIERS_8K + 1);
  localparam int WRITES_W = GROUP_W + 1;

  // Decision levels of the slicer on the output scale
  localparam int EDGE_16_3 = 324;
  localparam int EDGE_64_3 = 158;
  localparam int EDGE_64_5 = 316;
  localparam int EDGE_64_7 = 474;
  localparam int LEVEL_QPSK = 362;
  localparam int LEVEL_16QAM = 162;
  localparam int LEVEL_64QAM = 79;

  typedef enum logic [1:0] {
    SELECT_H1    = 2'd0,
    SELECT_PILOT = 2'd1,
    SELECT_LS    = 2'd2
  } select_e;

  typedef struct packed {
    logic [RECIP_W-1:0] mant;
    logic [SHIFT_W-1:0] shift;
  } recip_t;

  typedef struct packed {
    logic signed [OUT_W-1:0] q;
    logic signed [OUT_W-1:0] i;
  } decision_t;

  // Odd level magnitude of one decided component, sliced on the slicer's own edges
  function automatic logic [INDEX_W-2:0] level_magnitude(input constellation_e constellation,
                                                         input logic [OUT_W-1:0] magnitude);
    if (constellation == CONST_QPSK) begin
      return 3'd1;
    end else if (constellation == CONST_16QAM) begin
      return (magnitude >= OUT_W'(EDGE_16_3)) ? 3'd3 : 3'd1;
    end else if (magnitude >= OUT_W'(EDGE_64_7)) begin
      return 3'd7;
    end else if (magnitude >= OUT_W'(EDGE_64_5)) begin
      return 3'd5;
    end else if (magnitude >= OUT_W'(EDGE_64_3)) begin
      return 3'd3;
    end
    return 3'd1;
  endfunction

  // Mantissa and shift of 512 / (L * e), 2^16 <= mant < 2^17, shift stored as s - 15.
  // The constants are typed in from that formula, and the unit test checks them.
  function automatic recip_t recip_entry(input constellation_e constellation,
                                         input logic [INDEX_W-2:0] index_a,
                                         input logic [INDEX_W-2:0] index_b);
    logic [INDEX_W-2:0] low;
    logic [INDEX_W-2:0] high;
    recip_t entry;
    low   = (index_a < index_b) ? index_a : index_b;
    high  = (index_a < index_b) ? index_b : index_a;
    entry = '{mant: 17'd92692, shift: 3'd2};
    if (constellation == CONST_16QAM) begin
      case ({
        low, high
      })
        {3'd1, 3'd3} : entry = '{mant: 17'd82850, shift: 3'd3};
        {3'd3, 3'd3} : entry = '{mant: 17'd92056, shift: 3'd4};
        default:       entry = '{mant: 17'd103563, shift: 3'd1};
      endcase
    end else if (constellation != CONST_QPSK) begin
      case ({
        low, high
      })
        {3'd1, 3'd3} : entry = '{mant: 17'd84948, shift: 3'd2};
        {3'd1, 3'd5} : entry = '{mant: 17'd130689, shift: 3'd4};
        {3'd1, 3'd7} : entry = '{mant: 17'd67958, shift: 3'd4};
        {3'd3, 3'd3} : entry = '{mant: 17'd94387, shift: 3'd3};
        {3'd3, 3'd5} : entry = '{mant: 17'd99939, shift: 3'd4};
        {3'd3, 3'd7} : entry = '{mant: 17'd117170, shift: 3'd5};
        {3'd5, 3'd5} : entry = '{mant: 17'd67958, shift: 3'd4};
        {3'd5, 3'd7} : entry = '{mant: 17'd91836, shift: 3'd5};
        {3'd7, 3'd7} : entry = '{mant: 17'd69345, shift: 3'd5};
        default:       entry = '{mant: 17'd106185, shift: 3'd0};
      endcase
    end
    return entry;
  endfunction

endpackage

// Twiddle factors exp(-j 2 pi m / N_MAX) for the three non-trivial lanes
//
// Each lane folds its index into the first octant, reads the generated table
// and restores the quadrant with swaps and negations, so the table holds only
// N_MAX/8 + 1 entries. Latency is three cycles from index to twiddle.
module vb_fft_twiddle
  import vb_pkg::*;
  import vb_fft_pkg::*;
#(
    parameter  int N_MAX = FFT_N_MAX,
    localparam int LMAX  = $clog2(N_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  fft_idx_t [2:0] i_index,
    output cplx18_t  [2:0] o_twiddle
);

  localparam int ADDR_W = LMAX - 2;
  localparam int VALUE_W = 17;
  localparam logic [ADDR_W-1:0] OCTANT = ADDR_W'(N_MAX / 8);
  localparam logic [ADDR_W:0] QUARTER = (ADDR_W + 1)'(N_MAX / 4);

  typedef logic signed [MANT_W-1:0] mant_t;

  for (genvar k = 0; k < 3; k++) begin : g_lane
    logic [1:0] quadrant;
    logic [ADDR_W-1:0] residue;
    logic low_half;
    logic [ADDR_W-1:0] addr_r;
    logic [1:0] quadrant_r;
    logic [1:0] quadrant_rom_r;
    logic low_half_r;
    logic low_half_rom_r;
    logic [VALUE_W-1:0] rom_cos;
    logic [VALUE_W-1:0] rom_sin;
    mant_t cos_value;
    mant_t sin_value;
    cplx18_t twiddle_r;

    // Octant fold
    assign quadrant = i_index[k][LMAX-1-:2];
    assign residue  = i_index[k][ADDR_W-1:0];
    assign low_half = (residue <= OCTANT);

    always_ff @(posedge i_clk) begin
      addr_r <= low_half ? residue : ADDR_W'(QUARTER - (ADDR_W + 1)'(residue));
      quadrant_r <= quadrant;
      low_half_r <= low_half;
      quadrant_rom_r <= quadrant_r;
      low_half_rom_r <= low_half_r;
    end

    vb_fft_twiddle_rom #(
        .N_MAX(N_MAX)
    ) u_rom (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_addr (addr_r),
        .o_cos  (rom_cos),
        .o_sin  (rom_sin)
    );

    // Quadrant restore, W = cos - j sin
    assign cos_value = mant_t'({1'b0, low_half_rom_r ? rom_cos : rom_sin});
    assign sin_value = mant_t'({1'b0, low_half_rom_r ? rom_sin : rom_cos});

    always_ff @(posedge i_clk) begin
      case (quadrant_rom_r)
        2'd0: begin
          twiddle_r.re <= cos_value;
          twiddle_r.im <= -sin_value;
        end
        2'd1: begin
          twiddle_r.re <= -sin_value;
          twiddle_r.im <= -cos_value;
        end
        2'd2: begin
          twiddle_r.re <= -cos_value;
          twiddle_r.im <= sin_value;
        end
        default: begin
          twiddle_r.re <= sin_value;
          twiddle_r.im <= cos_value;
        end
      endcase
    end

    assign o_twiddle[k] = twiddle_r;
  end

endmodule

// Carrier derotator: multiplies each sample by exp(-j phase) and then advances the phase by i_cfo.
// The top 12 bits of the 24-bit phase address a quarter-wave sine table whose entries sit half a
// step off the grid, so the quadrant symmetry is exact and truncating the phase has no mean bias.
module vb_nco
  import vb_pkg::cplx12_t;
  import vb_pkg::SAMPLE_W;
  import vb_pkg::PHASE_W;
  import vb_sine_pkg::SIN_INDEX_W;
  import vb_sine_pkg::SIN_MAG_W;
  import vb_sine_pkg::sin_quarter;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  cplx12_t                   i_sample,
    input  logic signed [PHASE_W-1:0] i_cfo,
    output logic                      o_valid,
    output cplx12_t                   o_sample
);

  localparam int TRIG_W = SIN_MAG_W + 1;
  localparam int PROD_W = SAMPLE_W + TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int TRIG_SHIFT = SIN_MAG_W;
  localparam int Y_W = SUM_W - TRIG_SHIFT;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = 1 << (TRIG_SHIFT - 1);
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);

  // Phase accumulator
  logic [PHASE_W-1:0] phase_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_valid) begin
      phase_r <= phase_r + $unsigned(i_cfo);
    end
  end

  // Table address
  logic [5:0] valid_r;
  logic [1:0] quadrant_r[2];
  logic [SIN_INDEX_W-1:0] index_r;
  cplx12_t sample_r[3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[4:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    quadrant_r[0] <= phase_r[PHASE_W-1-:2];
    index_r       <= phase_r[PHASE_W-3-:SIN_INDEX_W];
    sample_r[0]   <= i_sample;
  end

  // Table read
  logic [SIN_MAG_W-1:0] mag_direct_r;
  logic [SIN_MAG_W-1:0] mag_mirror_r;

  always_ff @(posedge i_clk) begin
    mag_direct_r  <= sin_quarter(index_r);
    mag_mirror_r  <= sin_quarter(~index_r);
    quadrant_r[1] <= quadrant_r[0];
    sample_r[1]   <= sample_r[0];
  end

  // Quadrant signs
  logic signed [TRIG_W-1:0] direct;
  logic signed [TRIG_W-1:0] mirror;
  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;

  assign direct = $signed({1'b0, mag_direct_r});
  assign mirror = $signed({1'b0, mag_mirror_r});

  always_ff @(posedge i_clk) begin
    case (quadrant_r[1])
      2'd0: begin
        cos_r <= mirror;
        sin_r <= direct;
      end
      2'd1: begin
        cos_r <= -direct;
        sin_r <= mirror;
      end
      2'd2: begin
        cos_r <= -mirror;
        sin_r <= -direct;
      end
      default: begin
        cos_r <= direct;
        sin_r <= -mirror;
      end
    endcase
    sample_r[2] <= sample_r[1];
  end

  // Complex multiply by cos - j sin
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;
  logic signed [ SUM_W-1:0] out_re_r;
  logic signed [ SUM_W-1:0] out_im_r;

  always_ff @(posedge i_clk) begin
    re_cos_r <= PROD_W'(sample_r[2].re) * PROD_W'(cos_r);
    im_sin_r <= PROD_W'(sample_r[2].im) * PROD_W'(sin_r);
    im_cos_r <= PROD_W'(sample_r[2].im) * PROD_W'(cos_r);
    re_sin_r <= PROD_W'(sample_r[2].re) * PROD_W'(sin_r);

    out_re_r <= SUM_W'(re_cos_r) + SUM_W'(im_sin_r) + ROUND_HALF;
    out_im_r <= SUM_W'(im_cos_r) - SUM_W'(re_sin_r) + ROUND_HALF;
  end

  // Round and saturate
  function automatic logic signed [SAMPLE_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    logic signed [Y_W-1:0] shifted;
    shifted = Y_W'(value >>> TRIG_SHIFT);
    if (shifted > Y_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end else if (shifted < -Y_W'(SAMPLE_MAX)) begin
      return -SAMPLE_MAX;
    end
    return SAMPLE_W'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    o_sample.re <= saturate(out_re_r);
    o_sample.im <= saturate(out_im_r);
  end

  assign o_valid = valid_r[5];

endmodule

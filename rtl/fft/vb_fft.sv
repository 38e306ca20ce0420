// Sample buffer and radix-2^2 FFT/IFFT engine of one branch
//
// Windows are captured into one half of the sample buffer while a transform
// may read the other. A transform runs its passes through the two sets of the
// transform memory with 18-bit block floating point and leaves the result in
// natural order behind the client port, with one exponent for the whole
// transform.
module vb_fft
  import vb_pkg::*;
  import vb_fft_pkg::*;
#(
    parameter int N_MAX = FFT_N_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // Capture
    input  logic    i_cap_valid,
    input  cplx12_t i_cap_sample,
    input  logic    i_cap_start,
    input  logic    i_cap_half,
    input  logic    i_cap_abort,
    output logic    o_cap_done,

    // Transform job
    input  logic                    i_start,
    input  logic                    i_inverse,
    input  fft_mode_e               i_mode,
    input  logic                    i_src_sample,
    input  logic                    i_src_half,
    input  logic                    i_src_set,
    output logic                    o_done,
    output logic                    o_busy,
    output logic signed [EXP_W-1:0] o_exp,
    output logic                    o_result_set,

    // Client port
    input  tm_req_t i_tm_req,
    output tm_rsp_t o_tm_rsp
);

  localparam int LMAX = $clog2(N_MAX);
  localparam int J_W = LMAX - 2;

  // Sequencer
  logic sample_busy;
  logic sample_half;
  logic [1:0][PEAK_W-1:0] sample_peak;
  logic [1:0][PEAK_W-1:0] set_peak;
  logic peak_clear;
  logic peak_clear_set;
  logic sample_rd_valid;
  logic sample_rd_half;
  logic [J_W-1:0] sample_rd_addr;
  logic rd_valid;
  logic rd_set;
  fft_idx_t [3:0] rd_pos;
  logic wr_valid;
  logic wr_set;
  fft_idx_t [3:0] wr_pos;
  logic from_sample;
  logic swap_in;
  logic swap_out;
  logic radix2;
  logic signed [SHIFT_W-1:0] shift;
  fft_idx_t [2:0] twiddle_index;

  vb_fft_ctrl #(
      .N_MAX(N_MAX)
  ) u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_inverse        (i_inverse),
      .i_mode           (i_mode),
      .i_src_sample     (i_src_sample),
      .i_src_half       (i_src_half),
      .i_src_set        (i_src_set),
      .o_done           (o_done),
      .o_busy           (o_busy),
      .o_exp            (o_exp),
      .o_result_set     (o_result_set),
      .o_sample_busy    (sample_busy),
      .o_sample_half    (sample_half),
      .i_sample_peak    (sample_peak),
      .i_set_peak       (set_peak),
      .o_peak_clear     (peak_clear),
      .o_peak_clear_set (peak_clear_set),
      .o_sample_rd_valid(sample_rd_valid),
      .o_sample_rd_half (sample_rd_half),
      .o_sample_rd_addr (sample_rd_addr),
      .o_rd_valid       (rd_valid),
      .o_rd_set         (rd_set),
      .o_rd_pos         (rd_pos),
      .o_wr_valid       (wr_valid),
      .o_wr_set         (wr_set),
      .o_wr_pos         (wr_pos),
      .o_from_sample    (from_sample),
      .o_swap_in        (swap_in),
      .o_swap_out       (swap_out),
      .o_radix2         (radix2),
      .o_shift          (shift),
      .o_twiddle_index  (twiddle_index)
  );

  // Sample buffer
  cplx12_t [3:0] sample_data;

  vb_fft_sbuf #(
      .N_MAX(N_MAX)
  ) u_sbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cap_valid  (i_cap_valid),
      .i_cap_sample (i_cap_sample),
      .i_cap_start  (i_cap_start),
      .i_cap_half   (i_cap_half),
      .i_cap_abort  (i_cap_abort),
      .i_mode       (i_mode),
      .o_cap_done   (o_cap_done),
      .i_rd_valid   (sample_rd_valid),
      .i_rd_half    (sample_rd_half),
      .i_rd_addr    (sample_rd_addr),
      .o_rd_data    (sample_data),
      .o_peak       (sample_peak),
      .i_sample_busy(sample_busy),
      .i_sample_half(sample_half)
  );

  // Transform memory
  cplx18_t [3:0] set_data;
  cplx18_t [3:0] result;
  logic result_valid;

  vb_fft_tmem #(
      .N_MAX(N_MAX)
  ) u_tmem (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_mode          (i_mode),
      .i_rd_valid      (rd_valid),
      .i_rd_set        (rd_set),
      .i_rd_pos        (rd_pos),
      .o_rd_data       (set_data),
      .i_wr_valid      (result_valid),
      .i_wr_set        (wr_set),
      .i_wr_pos        (wr_pos),
      .i_wr_data       (result),
      .i_peak_clear    (peak_clear),
      .i_peak_clear_set(peak_clear_set),
      .o_peak          (set_peak),
      .i_engine_busy   (o_busy),
      .i_tm_req        (i_tm_req),
      .o_tm_rsp        (o_tm_rsp)
  );

  // Twiddles and butterfly
  cplx18_t [2:0] twiddle;
  logic read_valid_d1_r;
  logic read_valid_d2_r;
  logic read_valid_d3_r;

  vb_fft_twiddle #(
      .N_MAX(N_MAX)
  ) u_twiddle (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_index  (twiddle_index),
      .o_twiddle(twiddle)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_d1_r <= 1'b0;
      read_valid_d2_r <= 1'b0;
      read_valid_d3_r <= 1'b0;
    end else begin
      read_valid_d1_r <= rd_valid || sample_rd_valid;
      read_valid_d2_r <= read_valid_d1_r;
      read_valid_d3_r <= read_valid_d2_r;
    end
  end

  vb_fft_bfly u_bfly (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (read_valid_d3_r),
      .i_from_sample(from_sample),
      .i_sample     (sample_data),
      .i_data       (set_data),
      .i_swap_in    (swap_in),
      .i_swap_out   (swap_out),
      .i_radix2     (radix2),
      .i_shift      (shift),
      .i_twiddle    (twiddle),
      .o_valid      (result_valid),
      .o_data       (result)
  );

  // Checks
`ifndef SYNTHESIS
  ap_write_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_valid == wr_valid)
  else $error("vb_fft: butterfly output and write positions out of step");

  ap_done_idle_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tm_req.valid |-> !o_busy)
  else $error("vb_fft: client request during a transform");
`endif

endmodule

// Pass sequencer of the transform engine
//
// A job runs log2(N)/2 radix-4 passes and, when log2(N) is odd, one radix-2
// pass last. Each pass issues one butterfly of four points per cycle, then
// drains the pipeline so that the peak of what it wrote sets the next pass's
// input shift. Points are addressed in place, and the pass reads one
// transform-memory set and writes the other.
module vb_fft_ctrl
  import vb_pkg::*;
  import vb_fft_pkg::*;
#(
    parameter  int N_MAX = FFT_N_MAX,
    localparam int LMAX  = $clog2(N_MAX),
    localparam int J_W   = LMAX - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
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
    output logic                    o_sample_busy,
    output logic                    o_sample_half,

    // Peaks of the data each pass may read
    input logic [1:0][PEAK_W-1:0] i_sample_peak,
    input logic [1:0][PEAK_W-1:0] i_set_peak,
    output logic o_peak_clear,
    output logic o_peak_clear_set,

    // Sample-buffer read
    output logic           o_sample_rd_valid,
    output logic           o_sample_rd_half,
    output logic [J_W-1:0] o_sample_rd_addr,

    // Transform-memory read and write positions
    output logic           o_rd_valid,
    output logic           o_rd_set,
    output fft_idx_t [3:0] o_rd_pos,
    output logic           o_wr_valid,
    output logic           o_wr_set,
    output fft_idx_t [3:0] o_wr_pos,

    // Butterfly settings, constant through a pass
    output logic                      o_from_sample,
    output logic                      o_swap_in,
    output logic                      o_swap_out,
    output logic                      o_radix2,
    output logic signed [SHIFT_W-1:0] o_shift,
    output fft_idx_t    [        2:0] o_twiddle_index
);

  // Pipeline depths: read issue to butterfly input, butterfly, write port,
  // and the peak update that follows the last write
  localparam int READ_LAT = 4;
  localparam int TWIDDLE_LEAD = 3;
  localparam int BFLY_LAT = BFLY_LATENCY;
  localparam int WRITE_TAP = READ_LAT + BFLY_LAT - 1;
  localparam int DRAIN_CYCLES = WRITE_TAP + 4;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int PASS_W = 3;
  localparam bit ODD = (LMAX % 2) == 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_DRAIN,
    ST_DONE
  } state_e;

  state_e state_r, state_nxt;

  // Job parameters
  logic inverse_r, inverse_nxt;
  fft_mode_e mode_r, mode_nxt;
  logic src_sample_r, src_sample_nxt;
  logic src_half_r, src_half_nxt;
  logic src_set_r, src_set_nxt;

  // Pass state
  logic [PASS_W-1:0] pass_r, pass_nxt;
  logic [J_W-1:0] count_r, count_nxt;
  logic [DRAIN_W-1:0] drain_r, drain_nxt;
  logic signed [EXP_W-1:0] exp_r, exp_nxt;
  logic rd_set_r, rd_set_nxt;
  logic wr_set_r, wr_set_nxt;
  logic first_r, first_nxt;
  logic last_r, last_nxt;
  logic radix2_r, radix2_nxt;
  logic signed [SHIFT_W-1:0] shift_r, shift_nxt;
  logic [J_W-1:0] low_mask_r, low_mask_nxt;
  fft_idx_t digit_unit_r, digit_unit_nxt;
  logic [3:0] twiddle_shift_r, twiddle_shift_nxt;

  // Issue delay line
  logic [WRITE_TAP:1] issue_valid_r;
  logic [WRITE_TAP:1][J_W-1:0] issue_count_r;

  // Transform size
  logic mode_8k;
  int unsigned log2_points;
  logic [PASS_W-1:0] radix4_passes;
  logic [PASS_W-1:0] last_pass;
  logic [J_W-1:0] last_count;

  assign mode_8k = (mode_r == MODE_8K);
  assign log2_points = mode_8k ? LMAX : LMAX - 2;
  assign radix4_passes = PASS_W'(log2_points / 2);
  assign last_pass = ODD ? radix4_passes : radix4_passes - 1'b1;
  assign last_count = mode_8k ? '1 : J_W'((1 << (LMAX - 4)) - 1);

  // In-place positions of the four points of butterfly `count`
  function automatic fft_idx_t [3:0] point_positions(logic [J_W-1:0] count);
    fft_idx_t [3:0] pos;
    fft_idx_t base;
    logic [J_W-1:0] high;
    logic [J_W-1:0] low;
    if (radix2_r) begin
      base   = fft_idx_t'({count[J_W-1:1], 1'b0, count[0], 1'b0});
      pos[0] = base;
      pos[1] = base | fft_idx_t'(1);
      pos[2] = base | fft_idx_t'(4);
      pos[3] = base | fft_idx_t'(5);
    end else begin
      high = count & ~low_mask_r;
      low = count & low_mask_r;
      base = fft_idx_t'({high, 2'b00}) | fft_idx_t'(low);
      pos[0] = base;
      pos[1] = base | digit_unit_r;
      pos[2] = base | (digit_unit_r << 1);
      pos[3] = base | (digit_unit_r << 1) | digit_unit_r;
    end
    return pos;
  endfunction

  // Input shift from a peak
  function automatic logic signed [SHIFT_W-1:0] input_shift(logic [PEAK_W-1:0] peak, logic radix2,
                                                            logic clamp);
    int length;
    int shift;
    length = 0;
    for (int b = 0; b < PEAK_W; b++) begin
      if (peak[b]) begin
        length = b + 1;
      end
    end
    shift = length - (radix2 ? 15 : 14);
    if (clamp && shift < 0) begin
      shift = 0;
    end
    return SHIFT_W'(shift);
  endfunction

  // Pass geometry and sequencing
  logic setup_radix2;
  logic setup_first;
  int unsigned setup_digit;
  logic [PEAK_W-1:0] setup_peak;
  logic setup_rd_set;

  always_comb begin
    setup_first  = (pass_r == '0);
    setup_radix2 = ODD && (pass_r == radix4_passes);
    setup_digit  = log2_points - 2 - 2 * 32'(pass_r);
    setup_rd_set = setup_first ? src_set_r : wr_set_r;
    if (setup_first && src_sample_r) begin
      setup_peak = i_sample_peak[src_half_r];
    end else begin
      setup_peak = i_set_peak[setup_rd_set];
    end
  end

  always_comb begin
    state_nxt = state_r;
    inverse_nxt = inverse_r;
    mode_nxt = mode_r;
    src_sample_nxt = src_sample_r;
    src_half_nxt = src_half_r;
    src_set_nxt = src_set_r;
    pass_nxt = pass_r;
    count_nxt = count_r;
    drain_nxt = drain_r;
    exp_nxt = exp_r;
    rd_set_nxt = rd_set_r;
    wr_set_nxt = wr_set_r;
    first_nxt = first_r;
    last_nxt = last_r;
    radix2_nxt = radix2_r;
    shift_nxt = shift_r;
    low_mask_nxt = low_mask_r;
    digit_unit_nxt = digit_unit_r;
    twiddle_shift_nxt = twiddle_shift_r;
    o_peak_clear = 1'b0;
    o_peak_clear_set = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          inverse_nxt = i_inverse;
          mode_nxt = i_mode;
          src_sample_nxt = i_src_sample;
          src_half_nxt = i_src_half;
          src_set_nxt = i_src_set;
          pass_nxt = '0;
          exp_nxt = '0;
          state_nxt = ST_SETUP;
        end
      end

      ST_SETUP: begin
        first_nxt = setup_first;
        last_nxt = (pass_r == last_pass);
        radix2_nxt = setup_radix2;
        rd_set_nxt = setup_rd_set;
        wr_set_nxt = !setup_rd_set;
        shift_nxt = input_shift(setup_peak, setup_radix2, !setup_first);
        exp_nxt = exp_r + EXP_W'(input_shift(setup_peak, setup_radix2, !setup_first));
        low_mask_nxt = J_W'((1 << setup_digit) - 1);
        digit_unit_nxt = fft_idx_t'(1 << setup_digit);
        twiddle_shift_nxt = 4'(LMAX - 2 - setup_digit);
        o_peak_clear = 1'b1;
        o_peak_clear_set = !setup_rd_set;
        count_nxt = '0;
        state_nxt = ST_RUN;
      end

      ST_RUN: begin
        count_nxt = count_r + 1'b1;
        if (count_r == last_count) begin
          drain_nxt = DRAIN_W'(DRAIN_CYCLES - 1);
          state_nxt = ST_DRAIN;
        end
      end

      ST_DRAIN: begin
        drain_nxt = drain_r - 1'b1;
        if (drain_r == '0) begin
          if (last_r) begin
            state_nxt = ST_DONE;
          end else begin
            pass_nxt  = pass_r + 1'b1;
            state_nxt = ST_SETUP;
          end
        end
      end

      ST_DONE: begin
        state_nxt = ST_IDLE;
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      inverse_r <= 1'b0;
      mode_r <= MODE_8K;
      src_sample_r <= 1'b0;
      src_half_r <= 1'b0;
      src_set_r <= 1'b0;
      pass_r <= '0;
      count_r <= '0;
      drain_r <= '0;
      exp_r <= '0;
      rd_set_r <= 1'b0;
      wr_set_r <= 1'b0;
      first_r <= 1'b0;
      last_r <= 1'b0;
      radix2_r <= 1'b0;
      shift_r <= '0;
      low_mask_r <= '0;
      digit_unit_r <= '0;
      twiddle_shift_r <= '0;
    end else begin
      state_r <= state_nxt;
      inverse_r <= inverse_nxt;
      mode_r <= mode_nxt;
      src_sample_r <= src_sample_nxt;
      src_half_r <= src_half_nxt;
      src_set_r <= src_set_nxt;
      pass_r <= pass_nxt;
      count_r <= count_nxt;
      drain_r <= drain_nxt;
      exp_r <= exp_nxt;
      rd_set_r <= rd_set_nxt;
      wr_set_r <= wr_set_nxt;
      first_r <= first_nxt;
      last_r <= last_nxt;
      radix2_r <= radix2_nxt;
      shift_r <= shift_nxt;
      low_mask_r <= low_mask_nxt;
      digit_unit_r <= digit_unit_nxt;
      twiddle_shift_r <= twiddle_shift_nxt;
    end
  end

  // Issue delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= '0;
    end else begin
      issue_valid_r <= {issue_valid_r[WRITE_TAP-1:1], state_r == ST_RUN};
    end
  end

  always_ff @(posedge i_clk) begin
    issue_count_r <= {issue_count_r[WRITE_TAP-1:1], count_r};
  end

  // Read side
  logic read_sample;
  fft_idx_t [3:0] read_natural;
  fft_idx_t [3:0] read_pos;
  logic rd_valid_r;
  logic sample_rd_valid_r;
  fft_idx_t [3:0] rd_pos_r;
  logic [J_W-1:0] sample_rd_addr_r;

  assign read_sample  = first_r && src_sample_r;
  assign read_natural = point_positions(count_r);

  // The first pass reads natural order, so client-written data is found at
  // its digit-reversed position
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      if (first_r) begin
        read_pos[lane] = mode_8k ? fft_position(read_natural[lane], LMAX) :
            fft_position(read_natural[lane], LMAX - 2);
      end else begin
        read_pos[lane] = read_natural[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      sample_rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= (state_r == ST_RUN) && !read_sample;
      sample_rd_valid_r <= (state_r == ST_RUN) && read_sample;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_pos_r <= read_pos;
    sample_rd_addr_r <= count_r;
  end

  // Twiddle indices, k * q scaled to the largest transform
  logic [J_W-1:0] twiddle_position;
  fft_idx_t twiddle_base;
  fft_idx_t [2:0] twiddle_index_r;

  assign twiddle_position = issue_count_r[TWIDDLE_LEAD] & low_mask_r;
  assign twiddle_base = fft_idx_t'(twiddle_position) << twiddle_shift_r;

  always_ff @(posedge i_clk) begin
    if (radix2_r) begin
      twiddle_index_r <= '0;
    end else begin
      twiddle_index_r[0] <= twiddle_base;
      twiddle_index_r[1] <= twiddle_base << 1;
      twiddle_index_r[2] <= twiddle_base + (twiddle_base << 1);
    end
  end

  // Write side
  logic wr_valid_r;
  fft_idx_t [3:0] wr_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= issue_valid_r[WRITE_TAP];
    end
  end

  always_ff @(posedge i_clk) begin
    wr_pos_r <= point_positions(issue_count_r[WRITE_TAP]);
  end

  // Outputs
  assign o_done = (state_r == ST_DONE);
  assign o_busy = (state_r != ST_IDLE);
  assign o_exp = exp_r;
  assign o_result_set = wr_set_r;
  assign o_sample_busy = o_busy && src_sample_r;
  assign o_sample_half = src_half_r;
  assign o_sample_rd_valid = sample_rd_valid_r;
  assign o_sample_rd_half = src_half_r;
  assign o_sample_rd_addr = sample_rd_addr_r;
  assign o_rd_valid = rd_valid_r;
  assign o_rd_set = rd_set_r;
  assign o_rd_pos = rd_pos_r;
  assign o_wr_valid = wr_valid_r;
  assign o_wr_set = wr_set_r;
  assign o_wr_pos = wr_pos_r;
  assign o_from_sample = read_sample;
  assign o_swap_in = first_r && inverse_r;
  assign o_swap_out = last_r && inverse_r;
  assign o_radix2 = radix2_r;
  assign o_shift = shift_r;
  assign o_twiddle_index = twiddle_index_r;

  // Checks
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("vb_fft_ctrl: start while busy");

  ap_busy_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> o_busy)
  else $error("vb_fft_ctrl: busy not raised after start");

  ap_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done && !o_busy)
  else $error("vb_fft_ctrl: done longer than one cycle");

  ap_sets_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && o_wr_valid) |-> o_rd_set != o_wr_set)
  else $error("vb_fft_ctrl: pass reads and writes one set");

  ap_parameters_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_busy && !o_done) |=> $stable(
      inverse_r
  ) && $stable(
      mode_r
  ) && $stable(
      src_sample_r
  ))
  else $error("vb_fft_ctrl: job parameters changed");

  ap_drained_at_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_SETUP) |-> (issue_valid_r == '0) && !wr_valid_r && !rd_valid_r)
  else $error("vb_fft_ctrl: pass started before the previous one drained");
`endif

endmodule

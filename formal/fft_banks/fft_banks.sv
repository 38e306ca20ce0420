// Bank-conflict proof harness for the transform engine
module fft_banks
  import vb_pkg::*;
  import vb_fft_pkg::*;
#(
    parameter int N_MAX = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_inverse,
    input logic i_mode_8k,
    input logic i_src_sample,
    input logic i_src_half,
    input logic i_src_set,
    input logic [1:0][PEAK_W-1:0] i_sample_peak,
    input logic [1:0][PEAK_W-1:0] i_set_peak,
    input logic [GROUP_W-1:0] i_group,
    input fft_idx_t i_pos_a,
    input fft_idx_t i_pos_b
);

  localparam int LMAX = $clog2(N_MAX);
  localparam int J_W = LMAX - 2;
  localparam bit ODD = (LMAX % 2) == 1;

  function automatic logic distinct(logic [3:0][1:0] bank);
    return bank[0] != bank[1] && bank[0] != bank[2] && bank[0] != bank[3] &&
        bank[1] != bank[2] && bank[1] != bank[3] && bank[2] != bank[3];
  endfunction

  // Engine sequencing from reset, with starts only while idle
  logic started_r = 1'b0;
  logic done;
  logic busy;
  logic signed [EXP_W-1:0] exponent;
  logic result_set;
  logic sample_busy;
  logic sample_half;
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

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  vb_fft_ctrl #(
      .N_MAX(N_MAX)
  ) u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_inverse        (i_inverse),
      .i_mode           (i_mode_8k ? MODE_8K : MODE_2K),
      .i_src_sample     (i_src_sample),
      .i_src_half       (i_src_half),
      .i_src_set        (i_src_set),
      .o_done           (done),
      .o_busy           (busy),
      .o_exp            (exponent),
      .o_result_set     (result_set),
      .o_sample_busy    (sample_busy),
      .o_sample_half    (sample_half),
      .i_sample_peak    (i_sample_peak),
      .i_set_peak       (i_set_peak),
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

  // Banks of every beat
  logic [3:0][1:0] rd_bank;
  logic [3:0][1:0] wr_bank;
  logic [3:0][1:0] client_bank;
  fft_idx_t [3:0] client_pos;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      fft_idx_t natural;
      natural = fft_idx_t'({i_group, lane[1:0]});
      rd_bank[lane] = fft_bank(rd_pos[lane], ODD);
      wr_bank[lane] = fft_bank(wr_pos[lane], ODD);
      client_pos[lane] = i_mode_8k ? fft_position(natural, LMAX) : fft_position(natural, LMAX - 2);
      client_bank[lane] = fft_bank(client_pos[lane], ODD);
    end
  end

  // Environment
  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  am_start_idle :
  assume property (@(posedge i_clk) !i_start || !busy);

  am_group_in_range :
  assume property (@(posedge i_clk) int'(i_group) < (i_mode_8k ? N_MAX / 4 : N_MAX / 16));

  am_positions_in_range :
  assume property (@(posedge i_clk) (int'(i_pos_a) < N_MAX) && (int'(i_pos_b) < N_MAX));

  // Properties
  ap_read_banks :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !rd_valid || distinct(rd_bank));

  ap_write_banks :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !wr_valid || distinct(wr_bank));

  ap_sets_differ :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !rd_valid || !wr_valid ||
      (rd_set != wr_set));

  ap_read_in_range :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !rd_valid ||
      ((int'(rd_pos[0]) < N_MAX) && (int'(rd_pos[1]) < N_MAX) &&
       (int'(rd_pos[2]) < N_MAX) && (int'(rd_pos[3]) < N_MAX)));

  ap_write_in_range :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !wr_valid ||
      ((int'(wr_pos[0]) < N_MAX) && (int'(wr_pos[1]) < N_MAX) &&
       (int'(wr_pos[2]) < N_MAX) && (int'(wr_pos[3]) < N_MAX)));

  ap_client_banks :
  assert property (@(posedge i_clk) distinct(client_bank));

  // Bank and bank address together name one position
  ap_storage_unique :
  assert property (@(posedge i_clk) (i_pos_a == i_pos_b) || (fft_bank(
      i_pos_a, ODD
  ) != fft_bank(
      i_pos_b, ODD
  )) || (i_pos_a[J_W-1:0] != i_pos_b[J_W-1:0]));

endmodule

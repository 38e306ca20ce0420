// Sample buffer: two window halves of four banks each
//
// Capture writes the window's samples in order, bank = top two bits of the
// sample index, so the first pass reads the four quarters of the window in
// one cycle. Each half keeps the peak magnitude of its window for the first
// pass's shift.
module vb_fft_sbuf
  import vb_pkg::*;
  import vb_fft_pkg::*;
#(
    parameter  int N_MAX = FFT_N_MAX,
    localparam int LMAX  = $clog2(N_MAX),
    localparam int J_W   = LMAX - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Capture
    input  logic      i_cap_valid,
    input  cplx12_t   i_cap_sample,
    input  logic      i_cap_start,
    input  logic      i_cap_half,
    input  logic      i_cap_abort,
    input  fft_mode_e i_mode,
    output logic      o_cap_done,

    // Engine read, data four cycles after the address
    input  logic                          i_rd_valid,
    input  logic                          i_rd_half,
    input  logic    [J_W-1:0]             i_rd_addr,
    output cplx12_t [    3:0]             o_rd_data,
    output logic    [    1:0][PEAK_W-1:0] o_peak,

    // Half read by a transform in progress
    input logic i_sample_busy,
    input logic i_sample_half
);

  localparam int BANKS = 4;
  localparam int DEPTH = N_MAX / BANKS;
  localparam int MAG_W = SAMPLE_W - 1;

  // Capture state
  logic cap_active_r, cap_active_nxt;
  logic cap_half_r, cap_half_nxt;
  fft_mode_e cap_mode_r, cap_mode_nxt;
  logic [LMAX-1:0] cap_count_r, cap_count_nxt;
  logic cap_done_r, cap_done_nxt;

  logic write_now;
  logic write_half;
  logic write_first;
  logic [LMAX-1:0] write_index;
  logic [LMAX-1:0] last_index;
  logic [1:0] write_bank;
  logic [J_W-1:0] write_addr;
  fft_mode_e write_mode;

  assign write_mode = (i_cap_start) ? i_mode : cap_mode_r;
  assign last_index = (cap_mode_r == MODE_8K) ? LMAX'(N_MAX - 1) : LMAX'(N_MAX / 4 - 1);

  always_comb begin
    cap_active_nxt = cap_active_r;
    cap_half_nxt = cap_half_r;
    cap_mode_nxt = cap_mode_r;
    cap_count_nxt = cap_count_r;
    cap_done_nxt = 1'b0;
    write_now = 1'b0;
    write_first = 1'b0;
    write_index = cap_count_r;
    write_half = cap_half_r;

    if (i_cap_abort) begin
      cap_active_nxt = 1'b0;
    end else if (i_cap_valid && i_cap_start) begin
      write_now = 1'b1;
      write_first = 1'b1;
      write_index = '0;
      write_half = i_cap_half;
      cap_active_nxt = 1'b1;
      cap_half_nxt = i_cap_half;
      cap_mode_nxt = i_mode;
      cap_count_nxt = LMAX'(1);
    end else if (i_cap_valid && cap_active_r) begin
      write_now = 1'b1;
      cap_count_nxt = cap_count_r + 1'b1;
      if (cap_count_r == last_index) begin
        cap_active_nxt = 1'b0;
        cap_done_nxt   = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_active_r <= 1'b0;
      cap_half_r   <= 1'b0;
      cap_mode_r   <= MODE_8K;
      cap_count_r  <= '0;
      cap_done_r   <= 1'b0;
    end else begin
      cap_active_r <= cap_active_nxt;
      cap_half_r   <= cap_half_nxt;
      cap_mode_r   <= cap_mode_nxt;
      cap_count_r  <= cap_count_nxt;
      cap_done_r   <= cap_done_nxt;
    end
  end

  // Bank and address of the sample index
  always_comb begin
    if (write_mode == MODE_8K) begin
      write_bank = write_index[LMAX-1-:2];
      write_addr = write_index[J_W-1:0];
    end else begin
      write_bank = write_index[LMAX-3-:2];
      write_addr = J_W'(write_index[J_W-3:0]);
    end
  end

  // Bank ports, capture first
  logic [1:0][BANKS-1:0] port_en_r;
  logic [1:0][BANKS-1:0] port_we_r;
  logic [1:0][BANKS-1:0][J_W-1:0] port_addr_r;
  cplx12_t port_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= '0;
      port_we_r <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (write_now && write_half == half[0]) begin
            port_en_r[half][bank] <= (write_bank == bank[1:0]);
            port_we_r[half][bank] <= 1'b1;
          end else begin
            port_en_r[half][bank] <= i_rd_valid && (i_rd_half == half[0]);
            port_we_r[half][bank] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    port_wdata_r <= i_cap_sample;
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (write_now && write_half == half[0]) begin
          port_addr_r[half][bank] <= write_addr;
        end else begin
          port_addr_r[half][bank] <= i_rd_addr;
        end
      end
    end
  end

  // Banks
  logic [1:0][BANKS-1:0][$bits(cplx12_t)-1:0] bank_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      vb_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH($bits(cplx12_t))
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (port_en_r[half][bank]),
          .i_we   (port_we_r[half][bank]),
          .i_addr (port_addr_r[half][bank]),
          .i_wdata(port_wdata_r),
          .o_rdata(bank_rdata[half][bank])
      );
    end
  end

  // Read return, lane = bank
  logic rd_half_d1_r;
  logic rd_half_d2_r;
  cplx12_t [3:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    rd_half_d1_r <= i_rd_half;
    rd_half_d2_r <= rd_half_d1_r;
    for (int lane = 0; lane < 4; lane++) begin
      rd_data_r[lane] <= bank_rdata[rd_half_d2_r][lane];
    end
  end

  assign o_rd_data = rd_data_r;

  // Window peaks
  logic peak_update_r;
  logic peak_first_r;
  logic peak_half_r;
  logic [1:0][MAG_W-1:0] peak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_update_r <= 1'b0;
      peak_first_r <= 1'b0;
      peak_half_r <= 1'b0;
      peak_r <= '0;
    end else begin
      peak_update_r <= write_now;
      peak_first_r  <= write_first;
      peak_half_r   <= write_half;
      if (peak_update_r) begin
        logic [MAG_W-1:0] magnitude;
        magnitude = sample_magnitude(port_wdata_r);
        if (peak_first_r || magnitude > peak_r[peak_half_r]) begin
          peak_r[peak_half_r] <= magnitude;
        end
      end
    end
  end

  function automatic logic [MAG_W-1:0] sample_magnitude(cplx12_t sample);
    logic [MAG_W-1:0] re;
    logic [MAG_W-1:0] im;
    re = sample.re[SAMPLE_W-1] ? ~sample.re[MAG_W-1:0] : sample.re[MAG_W-1:0];
    im = sample.im[SAMPLE_W-1] ? ~sample.im[MAG_W-1:0] : sample.im[MAG_W-1:0];
    return (re > im) ? re : im;
  endfunction

  assign o_peak[0]  = PEAK_W'(peak_r[0]);
  assign o_peak[1]  = PEAK_W'(peak_r[1]);
  assign o_cap_done = cap_done_r;

  // Checks
`ifndef SYNTHESIS
  ap_capture_owned_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_now && i_sample_busy) |-> write_half != i_sample_half)
  else $error("vb_fft_sbuf: capture writes the half a transform is reading");

  ap_read_no_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_now && i_rd_valid) |-> write_half != i_rd_half)
  else $error("vb_fft_sbuf: capture and transform read meet in one half");

  ap_done_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_done |-> peak_update_r)
  else $error("vb_fft_sbuf: capture done without its last write");
`endif

endmodule

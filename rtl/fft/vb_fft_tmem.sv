// Transform memory: two sets of four banks with the client port
//
// A storage position goes to bank = base-4 digit sum mod 4 and to the bank
// address formed by the position without its top digit. That makes the four
// points of every butterfly, and the four consecutive natural indices of a
// client beat, fall in four different banks. The client port maps natural
// order to the digit-reversed position that the in-place transform uses.
module vb_fft_tmem
  import vb_pkg::*;
  import vb_fft_pkg::*;
#(
    parameter  int N_MAX = FFT_N_MAX,
    localparam int LMAX  = $clog2(N_MAX),
    localparam int J_W   = LMAX - 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Transform size of the client mapping
    input fft_mode_e i_mode,

    // Engine read, data three cycles after the positions
    input  logic           i_rd_valid,
    input  logic           i_rd_set,
    input  fft_idx_t [3:0] i_rd_pos,
    output cplx18_t  [3:0] o_rd_data,

    // Engine write
    input logic           i_wr_valid,
    input logic           i_wr_set,
    input fft_idx_t [3:0] i_wr_pos,
    input cplx18_t  [3:0] i_wr_data,

    // Peak magnitude of each set since its last clear
    input  logic                   i_peak_clear,
    input  logic                   i_peak_clear_set,
    output logic [1:0][PEAK_W-1:0] o_peak,

    // Client port, only while the engine is idle
    input  logic    i_engine_busy,
    input  tm_req_t i_tm_req,
    output tm_rsp_t o_tm_rsp
);

  localparam int BANKS = 4;
  localparam int DEPTH = N_MAX / BANKS;
  localparam bit ODD = (LMAX % 2) == 1;

  // Client positions
  fft_idx_t [3:0] client_pos;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      fft_idx_t natural;
      natural = fft_idx_t'({i_tm_req.group, lane[1:0]});
      if (i_mode == MODE_8K) begin
        client_pos[lane] = fft_position(natural, LMAX);
      end else begin
        client_pos[lane] = fft_position(natural, LMAX - 2);
      end
    end
  end

  // Request of this cycle: engine write, engine read or client
  logic [1:0] access_valid;
  logic [1:0] access_write;
  fft_idx_t [1:0][3:0] access_pos;
  cplx18_t [1:0][3:0] access_wdata;
  logic [1:0][3:0][1:0] access_bank;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      access_valid[set] = 1'b0;
      access_write[set] = 1'b0;
      access_pos[set]   = client_pos;
      access_wdata[set] = i_tm_req.wdata;
      if (i_wr_valid && i_wr_set == set[0]) begin
        access_valid[set] = 1'b1;
        access_write[set] = 1'b1;
        access_pos[set]   = i_wr_pos;
        access_wdata[set] = i_wr_data;
      end else if (i_rd_valid && i_rd_set == set[0]) begin
        access_valid[set] = 1'b1;
        access_pos[set]   = i_rd_pos;
      end else if (i_tm_req.valid && i_tm_req.set == set[0]) begin
        access_valid[set] = 1'b1;
        access_write[set] = i_tm_req.write;
      end
      for (int lane = 0; lane < 4; lane++) begin
        access_bank[set][lane] = fft_bank(access_pos[set][lane], ODD);
      end
    end
  end

  // Bank crossbar into the port registers
  logic [1:0][BANKS-1:0] port_en_r;
  logic [1:0][BANKS-1:0] port_we_r;
  logic [1:0][BANKS-1:0][J_W-1:0] port_addr_r;
  cplx18_t [1:0][BANKS-1:0] port_wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_en_r <= '0;
      port_we_r <= '0;
    end else begin
      for (int set = 0; set < 2; set++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          port_en_r[set][bank] <= access_valid[set];
          port_we_r[set][bank] <= access_write[set];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int set = 0; set < 2; set++) begin
      for (int lane = 0; lane < 4; lane++) begin
        port_addr_r[set][access_bank[set][lane]]  <= access_pos[set][lane][J_W-1:0];
        port_wdata_r[set][access_bank[set][lane]] <= access_wdata[set][lane];
      end
    end
  end

  // Banks
  logic [1:0][BANKS-1:0][CPLX18_W-1:0] bank_rdata;

  for (genvar set = 0; set < 2; set++) begin : g_set
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      vb_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(CPLX18_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (port_en_r[set][bank]),
          .i_we   (port_we_r[set][bank]),
          .i_addr (port_addr_r[set][bank]),
          .i_wdata(port_wdata_r[set][bank]),
          .o_rdata(bank_rdata[set][bank])
      );
    end
  end

  // Read return: remember which set and bank each lane went to
  logic read_set;
  logic [3:0][1:0] read_bank;
  logic client_read;
  logic read_set_d1_r;
  logic read_set_d2_r;
  logic [3:0][1:0] read_bank_d1_r;
  logic [3:0][1:0] read_bank_d2_r;
  logic [2:0] client_read_r;
  cplx18_t [3:0] rd_data_r;

  assign client_read = i_tm_req.valid && !i_tm_req.write;
  assign read_set = i_rd_valid ? i_rd_set : i_tm_req.set;
  assign read_bank = access_bank[read_set];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_read_r <= '0;
    end else begin
      client_read_r <= {client_read_r[1:0], client_read};
    end
  end

  always_ff @(posedge i_clk) begin
    read_set_d1_r  <= read_set;
    read_set_d2_r  <= read_set_d1_r;
    read_bank_d1_r <= read_bank;
    read_bank_d2_r <= read_bank_d1_r;
    for (int lane = 0; lane < 4; lane++) begin
      rd_data_r[lane] <= bank_rdata[read_set_d2_r][read_bank_d2_r[lane]];
    end
  end

  assign o_rd_data = rd_data_r;
  assign o_tm_rsp.valid = client_read_r[2];
  assign o_tm_rsp.rdata = rd_data_r;

  // Peaks of written data, two cycles behind the write port. The first client
  // write after the engine has written a set starts that set's peak afresh,
  // so data prepared for a transform is not scaled by the set's old contents.
  logic write_any;
  logic write_set;
  logic client_write_r;
  logic peak_valid_r;
  logic peak_set_r;
  logic peak_client_r;
  logic [1:0][PEAK_W-1:0] pair_peak_r;
  logic [1:0][PEAK_W-1:0] peak_r;
  logic [1:0] engine_owned_r;
  logic [PEAK_W-1:0] beat_peak;

  function automatic logic [PEAK_W-1:0] larger(logic [PEAK_W-1:0] a, logic [PEAK_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [PEAK_W-1:0] point_peak(cplx18_t point);
    return larger(fft_magnitude(point.re), fft_magnitude(point.im));
  endfunction

  assign write_any = (port_en_r[0][0] && port_we_r[0][0]) || (port_en_r[1][0] && port_we_r[1][0]);
  assign write_set = port_en_r[1][0] && port_we_r[1][0];

  assign beat_peak = larger(pair_peak_r[0], pair_peak_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_write_r <= 1'b0;
      peak_valid_r <= 1'b0;
      peak_set_r <= 1'b0;
      peak_client_r <= 1'b0;
      peak_r <= '0;
      engine_owned_r <= '1;
    end else begin
      client_write_r <= i_tm_req.valid && i_tm_req.write;
      peak_valid_r <= write_any;
      peak_set_r <= write_set;
      peak_client_r <= client_write_r;
      if (i_peak_clear) begin
        peak_r[i_peak_clear_set] <= '0;
        engine_owned_r[i_peak_clear_set] <= 1'b1;
      end else if (peak_valid_r) begin
        if (peak_client_r && engine_owned_r[peak_set_r]) begin
          peak_r[peak_set_r] <= beat_peak;
          engine_owned_r[peak_set_r] <= 1'b0;
        end else begin
          peak_r[peak_set_r] <= larger(peak_r[peak_set_r], beat_peak);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pair_peak_r[0] <= larger(
        point_peak(port_wdata_r[write_set][0]), point_peak(port_wdata_r[write_set][1])
    );
    pair_peak_r[1] <= larger(
        point_peak(port_wdata_r[write_set][2]), point_peak(port_wdata_r[write_set][3])
    );
  end

  assign o_peak = peak_r;

  // Checks
`ifndef SYNTHESIS
  logic [1:0] lanes_distinct;

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      lanes_distinct[set] = 1'b1;
      for (int a = 0; a < 4; a++) begin
        for (int b = a + 1; b < 4; b++) begin
          if (access_bank[set][a] == access_bank[set][b]) begin
            lanes_distinct[set] = 1'b0;
          end
        end
      end
    end
  end

  ap_set0_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_valid[0] |-> lanes_distinct[0])
  else $error("vb_fft_tmem: two points of one beat in one bank of set 0");

  ap_set1_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access_valid[1] |-> lanes_distinct[1])
  else $error("vb_fft_tmem: two points of one beat in one bank of set 1");

  ap_client_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tm_req.valid |-> !i_engine_busy && !i_rd_valid && !i_wr_valid)
  else $error("vb_fft_tmem: client request while a transform runs");

  ap_one_write_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(port_en_r[0][0] && port_we_r[0][0] && port_en_r[1][0] && port_we_r[1][0]))
  else $error("vb_fft_tmem: both sets written in one cycle");

  // Every group of a set must be rewritten before a transform reads client data
  logic [1:0][DEPTH-1:0] client_groups_r;
  logic [1:0] client_fresh_r;
  logic [1:0] groups_complete;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_groups_r <= '0;
      client_fresh_r  <= '1;
    end else begin
      if (i_peak_clear) begin
        client_groups_r[i_peak_clear_set] <= '0;
        client_fresh_r[i_peak_clear_set]  <= 1'b1;
      end
      if (i_tm_req.valid && i_tm_req.write) begin
        if (client_fresh_r[i_tm_req.set]) begin
          client_groups_r[i_tm_req.set] <= '0;
        end
        client_groups_r[i_tm_req.set][i_tm_req.group[J_W-1:0]] <= 1'b1;
        client_fresh_r[i_tm_req.set] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int set = 0; set < 2; set++) begin
      groups_complete[set] = 1'b1;
      for (int group = 0; group < DEPTH; group++) begin
        if (group < ((i_mode == MODE_8K) ? DEPTH : DEPTH / 4) && !client_groups_r[set][group]) begin
          groups_complete[set] = 1'b0;
        end
      end
    end
  end

  ap_client_data_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid && !engine_owned_r[i_rd_set]) |-> groups_complete[i_rd_set])
  else $error("vb_fft_tmem: transform reads a set that the client has only partly written");

  ap_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peak_clear |-> !peak_valid_r)
  else $error("vb_fft_tmem: peak cleared while a write is being counted");
`endif

endmodule

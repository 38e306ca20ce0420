// Two-port RAM wrapper, one read and one write port
//
// Read data is valid the cycle after the read. A read and a write of the same
// address in one cycle return the old contents, and a write changes only the
// bits set in its mask. For synthesis an array over FLOP_BITS bits is built
// from ASAP7 fakeregfile_128x64 macros.
module vb_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    parameter int FLOP_BITS = 4096,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef VB_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS && (DEPTH * WIDTH > FLOP_BITS);

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_DEPTH = 128;
    localparam int MACRO_WIDTH = 64;
    localparam int MACRO_ADDR_W = 7;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [COLS*MACRO_WIDTH-1:0] wmask_padded;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_r;

    assign wdata_padded = (COLS * MACRO_WIDTH)'(i_wr_data);
    assign wmask_padded = (COLS * MACRO_WIDTH)'(i_wr_mask);
    assign wr_row = (ROWS > 1) ? ROW_W'(i_wr_addr >> MACRO_ADDR_W) : '0;
    assign rd_row = (ROWS > 1) ? ROW_W'(i_rd_addr >> MACRO_ADDR_W) : '0;

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
            .raddr_in (MACRO_ADDR_W'(i_rd_addr)),
            .rdata_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
            .waddr_in (MACRO_ADDR_W'(i_wr_addr)),
            .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_padded[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rd_data = WIDTH'(row_rdata[rd_row_r]);
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rdata_r <= mem[i_rd_addr];
      end
    end

    assign o_rd_data = rdata_r;
  end

  // Checks
`ifndef SYNTHESIS
  ap_wr_range :
  assert property (@(posedge i_clk) disable iff (!i_wr_en) int'(i_wr_addr) < DEPTH)
  else $error("vb_ram_1r1w: write address %0d out of range", i_wr_addr);

  ap_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rd_en) int'(i_rd_addr) < DEPTH)
  else $error("vb_ram_1r1w: read address %0d out of range", i_rd_addr);
`endif

endmodule

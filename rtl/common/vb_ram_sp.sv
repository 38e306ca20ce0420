// Single-port RAM wrapper
//
// One read or one write per cycle, read data valid the cycle after the read.
// In simulation the array is a plain model with no reset. For synthesis an
// array over 4,096 bits is built from ASAP7 fakeram7 macros, tiled in depth
// and width, because the flow refuses larger flop arrays.
module vb_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 36,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef VB_MACROS
  localparam bit USE_MACRO = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Tile shape
    localparam int MACRO_DEPTH = (DEPTH > 256) ? 2048 : 256;
    localparam int MACRO_WIDTH = (DEPTH > 256) ? 39 : 32;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_r;

    assign wdata_padded = (COLS * MACRO_WIDTH)'(i_wdata);
    assign row_sel = (ROWS > 1) ? ROW_W'(i_addr >> MACRO_ADDR_W) : '0;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        row_sel_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;
      logic [MACRO_ADDR_W-1:0] row_addr;

      assign row_en = i_en && (row_sel == ROW_W'(row));
      assign row_addr = MACRO_ADDR_W'(i_addr);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (DEPTH > 256) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(row_addr),
              .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (row_en),
              .we_in  (i_we),
              .addr_in(row_addr),
              .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign o_rdata = WIDTH'(row_rdata[row_sel_r]);
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

  // Checks
`ifndef SYNTHESIS
  ap_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_en) int'(i_addr) < DEPTH)
  else $error("vb_ram_sp: address %0d out of range", i_addr);
`endif

endmodule

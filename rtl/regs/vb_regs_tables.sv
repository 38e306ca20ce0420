// Firmware tables: reference signs, pilot positions, coefficients, kernel and gains
//
// The reference-sign and coefficient tables are RAMs with one replica per
// receiver read port, all written together from APB, so every reader gets its
// own port without arbitration. A coefficient word holds a row of four taps,
// which frequency interpolation reads in one cycle. The position tables, the
// kernel and the gains are flops because the receiver needs every entry at
// once. APB reads return data the cycle after the read strobe, from replica 0
// or from the registered flop mux. Every APB input here comes from a register.
module vb_regs_tables
  import vb_pkg::*;
  import vb_regs_pkg::*;
#(
    parameter  int NUM_BRANCHES = 1,
    localparam int SIGN_PORTS   = NUM_BRANCHES + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB side
    input  logic          i_wr,
    input  logic          i_rd,
    input  logic          i_rd_start,
    input  table_e        i_table,
    input  logic   [ 7:0] i_index,
    input  logic   [31:0] i_wdata,
    output logic   [31:0] o_rdata,

    // Receiver side
    input  logic                                        i_running,
    output logic [          CP_MAX-1:0][ CARRIER_W-1:0] o_cp_table,
    output logic [         TPS_MAX-1:0][ CARRIER_W-1:0] o_tps_table,
    output logic [TBL_KERNEL_WORDS-1:0][    MANT_W-1:0] o_kernel,
    output logic [  TBL_GAIN_WORDS-1:0][TBL_GAIN_W-1:0] o_gain,
    input  logic [     SIGN_ADDR_W-1:0]                 i_sign_addr    [  SIGN_PORTS],
    output logic [                31:0]                 o_sign_word    [  SIGN_PORTS],
    input  logic [ COEF_ROW_ADDR_W-1:0]                 i_coef_row_addr[NUM_BRANCHES],
    output logic [        4*COEF_W-1:0]                 o_coef_row     [NUM_BRANCHES]
);

  logic                                          sign_write;
  logic                                          sign_access;
  logic                                          coef_read;
  table_e                                        read_table_r;
  logic   [                31:0]                 flop_rdata_r;
  logic   [                31:0]                 flop_rdata_nxt;

  logic   [          CP_MAX-1:0][ CARRIER_W-1:0] cp_r;
  logic   [         TPS_MAX-1:0][ CARRIER_W-1:0] tps_r;
  logic   [TBL_KERNEL_WORDS-1:0][    MANT_W-1:0] kernel_r;
  logic   [  TBL_GAIN_WORDS-1:0][TBL_GAIN_W-1:0] gain_r;

  assign sign_write  = i_wr && (i_table == TABLE_SIGN);
  assign sign_access = sign_write || (i_rd_start && (i_table == TABLE_SIGN));
  assign coef_read   = i_rd_start && (i_table == TABLE_COEF);

  // Reference-sign replicas. Here and in the coefficient RAMs the address
  // follows i_running rather than the access strobes. Tables are only
  // accessed while the receiver is stopped, so both choose the same address,
  // except that a write accepted in the last stopped cycle lands in the first
  // running one. That write keeps the port, which no receiver unit reads so
  // soon after the start.
  for (genvar port = 0; port < SIGN_PORTS; port++) begin : g_sign
    vb_ram_sp #(
        .DEPTH(SIGN_WORDS),
        .WIDTH(32)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (sign_access || i_running),
        .i_we   (sign_write),
        .i_addr ((i_running && !sign_write) ? i_sign_addr[port] : SIGN_ADDR_W'(i_index)),
        .i_wdata(i_wdata),
        .o_rdata(o_sign_word[port])
    );
  end

  // Coefficient replicas, one row of four taps per word. APB writes one tap
  // through the write mask and reads a row through the read port while the
  // receiver is stopped. The 4,096 bits of a replica go into a register file
  // even though they are at the wrapper's flop limit, because in flops with
  // their write decode and read mux they take about 21,000 cells, eleven times
  // the area of the macro.
  logic [COEF_TAPS-1:0][COEF_W-1:0] coef_mask;
  logic [          1:0]             coef_column_r;

  always_comb begin
    coef_mask = '0;
    coef_mask[i_index[1:0]] = '1;
  end

  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_coef
    vb_ram_1r1w #(
        .DEPTH    (COEF_ROWS),
        .WIDTH    (COEF_TAPS * COEF_W),
        .FLOP_BITS(0)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (i_wr && (i_table == TABLE_COEF)),
        .i_wr_addr(i_index[7:2]),
        .i_wr_data({COEF_TAPS{i_wdata[COEF_W-1:0]}}),
        .i_wr_mask(coef_mask),
        .i_rd_en  (coef_read || i_running),
        .i_rd_addr(i_running ? i_coef_row_addr[branch] : i_index[7:2]),
        .o_rd_data(o_coef_row[branch])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      coef_column_r <= i_index[1:0];
    end
  end

  // Flop tables keep their contents through reset
  always_ff @(posedge i_clk) begin
    if (i_wr) begin
      case (i_table)
        TABLE_CP: cp_r[i_index] <= i_wdata[CARRIER_W-1:0];
        TABLE_TPS: tps_r[i_index] <= i_wdata[CARRIER_W-1:0];
        TABLE_KERNEL: kernel_r[i_index] <= i_wdata[MANT_W-1:0];
        TABLE_GAIN: gain_r[i_index] <= i_wdata[TBL_GAIN_W-1:0];
        default: ;
      endcase
    end
  end

  // Flop table read mux
  always_comb begin
    flop_rdata_nxt = '0;
    case (i_table)
      TABLE_CP: flop_rdata_nxt = 32'(cp_r[i_index]);
      TABLE_TPS: flop_rdata_nxt = 32'(tps_r[i_index]);
      TABLE_KERNEL: flop_rdata_nxt = 32'(kernel_r[i_index]);
      TABLE_GAIN: flop_rdata_nxt = 32'(gain_r[i_index]);
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_table_r <= TABLE_SIGN;
    end else begin
      if (i_rd) begin
        read_table_r <= i_table;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      flop_rdata_r <= flop_rdata_nxt;
    end
  end

  always_comb begin
    case (read_table_r)
      TABLE_SIGN: o_rdata = o_sign_word[0];
      TABLE_COEF: o_rdata = 32'(o_coef_row[0][coef_column_r*COEF_W+:COEF_W]);
      default: o_rdata = flop_rdata_r;
    endcase
  end

  assign o_cp_table  = cp_r;
  assign o_tps_table = tps_r;
  assign o_kernel    = kernel_r;
  assign o_gain      = gain_r;

  // Checks
`ifndef SYNTHESIS
  ap_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr && i_rd))
  else $error("vb_regs_tables: read and write in one cycle");

  ap_idle_when_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> !i_running)
  else $error("vb_regs_tables: APB table read while the receiver runs");

  ap_write_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |-> !$past(i_running))
  else $error("vb_regs_tables: APB table write while the receiver runs");

  ap_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr || i_rd |-> (i_table == TABLE_SIGN && int'(i_index) < SIGN_WORDS)
      || (i_table == TABLE_CP && int'(i_index) < CP_MAX)
      || (i_table == TABLE_TPS && int'(i_index) < TPS_MAX)
      || (i_table == TABLE_COEF)
      || (i_table == TABLE_KERNEL && int'(i_index) < TBL_KERNEL_WORDS)
      || (i_table == TABLE_GAIN && int'(i_index) < TBL_GAIN_WORDS))
  else $error("vb_regs_tables: index %0d out of range", i_index);
`endif

endmodule

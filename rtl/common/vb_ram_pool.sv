// Several equal single-port RAMs packed end to end into shared banks
//
// Region r starts at word r * SPACING of one linear space, and the space is cut
// into single-port banks of BANK_DEPTH words, so a region a little deeper than
// a bank does not cost a second, mostly empty row of macros. Every port reaches
// one region word per cycle with the timing of vb_ram_sp. Ports active in the
// same cycle must fall in different banks, which o_bank lets a user check.
// Words of a region from SPACING on sit in flops, where a read and a write of
// the same word in one cycle return the old contents.
module vb_ram_pool #(
    parameter  int PORTS      = 2,
    parameter  int REGIONS    = 2,
    parameter  int DEPTH      = 2048,
    parameter  int SPACING    = DEPTH,
    parameter  int WIDTH      = 36,
    parameter  int BANK_DEPTH = 2048,
    localparam int ADDR_W     = $clog2(DEPTH),
    localparam int REGION_W   = (REGIONS > 1) ? $clog2(REGIONS) : 1,
    localparam int BANKS      = (REGIONS * SPACING + BANK_DEPTH - 1) / BANK_DEPTH,
    localparam int BANK_W     = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input  logic                           i_clk,
    input  logic [PORTS-1:0]               i_en,
    input  logic [PORTS-1:0]               i_we,
    input  logic [PORTS-1:0][REGION_W-1:0] i_region,
    input  logic [PORTS-1:0][  ADDR_W-1:0] i_addr,
    input  logic [PORTS-1:0][   WIDTH-1:0] i_wdata,
    output logic [PORTS-1:0][   WIDTH-1:0] o_rdata,
    output logic [PORTS-1:0][  BANK_W-1:0] o_bank
);

  localparam int LINEAR_W = $clog2(BANKS * BANK_DEPTH);
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int SPILL = (DEPTH > SPACING) ? DEPTH - SPACING : 0;
  localparam int SPILL_W = (SPILL > 1) ? $clog2(SPILL) : 1;

  // Linear address of each port
  logic [PORTS-1:0][LINEAR_W-1:0] linear;
  logic [PORTS-1:0] spill;
  logic [PORTS-1:0][BANK_ADDR_W-1:0] line;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [LINEAR_W-1:0] base;
      base = '0;
      for (int region = 1; region < REGIONS; region++) begin
        if (i_region[port] == REGION_W'(region)) begin
          base = LINEAR_W'(region * SPACING);
        end
      end
      linear[port] = base + LINEAR_W'(i_addr[port]);
      spill[port]  = (SPILL > 0) && (int'(i_addr[port]) >= SPACING);
      o_bank[port] = BANK_W'(linear[port] >> BANK_ADDR_W);
      line[port]   = BANK_ADDR_W'(linear[port]);
    end
  end

  // Banks, each taken by the lowest active port that falls in it
  logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_en;
    logic bank_we;
    logic [BANK_ADDR_W-1:0] bank_addr;
    logic [WIDTH-1:0] bank_wdata;

    always_comb begin
      bank_en = 1'b0;
      bank_we = 1'b0;
      bank_addr = '0;
      bank_wdata = '0;
      for (int port = PORTS - 1; port >= 0; port--) begin
        if (i_en[port] && !spill[port] && (o_bank[port] == BANK_W'(bank))) begin
          bank_en = 1'b1;
          bank_we = i_we[port];
          bank_addr = line[port];
          bank_wdata = i_wdata[port];
        end
      end
    end

    vb_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en),
        .i_we   (bank_we),
        .i_addr (bank_addr),
        .i_wdata(bank_wdata),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Read data of each port from the bank or spill word it read last
  logic [PORTS-1:0][BANK_W-1:0] rd_bank_r;
  logic [PORTS-1:0] rd_spill_r;
  logic [PORTS-1:0][WIDTH-1:0] spill_rdata_r;

  if (SPILL > 0) begin : g_spill
    logic [WIDTH-1:0] spill_mem_r[REGIONS][SPILL];

    always_ff @(posedge i_clk) begin
      for (int port = 0; port < PORTS; port++) begin
        if (i_en[port] && spill[port]) begin
          if (i_we[port]) begin
            spill_mem_r[i_region[port]][SPILL_W'(int'(i_addr[port])-SPACING)] <= i_wdata[port];
          end else begin
            spill_rdata_r[port] <= spill_mem_r[i_region[port]][SPILL_W'(int'(i_addr[port]) - SPACING)];
          end
        end
      end
    end
  end else begin : g_no_spill
    assign spill_rdata_r = '0;
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (i_en[port] && !i_we[port]) begin
        rd_bank_r[port]  <= o_bank[port];
        rd_spill_r[port] <= spill[port];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      o_rdata[port] = rd_spill_r[port] ? spill_rdata_r[port] : bank_rdata[rd_bank_r[port]];
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic bank_clash;
  logic checks_on_r;

  // Enables are not gated with the reset, so the arbitrary state before the
  // first clock edge may enable any port. The checks start after that edge.
  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    checks_on_r <= 1'b1;
  end

  always_comb begin
    bank_clash = 1'b0;
    for (int first = 0; first < PORTS; first++) begin
      for (int second = first + 1; second < PORTS; second++) begin
        if (i_en[first] && i_en[second] && !spill[first] && !spill[second] &&
            (o_bank[first] == o_bank[second])) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  ap_bank_clash :
  assert property (@(posedge i_clk) disable iff (!checks_on_r) !bank_clash)
  else $error("vb_ram_pool: two ports in one bank");

  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    ap_addr_range :
    assert property (@(posedge i_clk) disable iff (!checks_on_r || !i_en[port])
                   int'(i_addr[port]) < DEPTH)
    else $error("vb_ram_pool: port %0d address %0d out of range", port, i_addr[port]);

    ap_region_range :
    assert property (@(posedge i_clk) disable iff (!checks_on_r || !i_en[port])
                   int'(i_region[port]) < REGIONS)
    else $error("vb_ram_pool: port %0d region %0d out of range", port, i_region[port]);
  end
`endif

endmodule

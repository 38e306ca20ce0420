// Random reads and writes on one pool, checked against a plain array per region
module pool_harness #(
    parameter int PORTS   = 2,
    parameter int REGIONS = 2,
    parameter int DEPTH   = 3077,
    parameter int SPACING = DEPTH,
    parameter int WIDTH   = 36,
    parameter int CYCLES  = 40_000,
    parameter int SEED    = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int BANK_DEPTH = 2048;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int REGION_W = (REGIONS > 1) ? $clog2(REGIONS) : 1;
  localparam int BANKS = (REGIONS * SPACING + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic [PORTS-1:0] en;
  logic [PORTS-1:0] we;
  logic [PORTS-1:0][REGION_W-1:0] region;
  logic [PORTS-1:0][ADDR_W-1:0] addr;
  logic [PORTS-1:0][WIDTH-1:0] wdata;
  logic [PORTS-1:0][WIDTH-1:0] rdata;
  logic [PORTS-1:0][BANK_W-1:0] bank;

  vb_ram_pool #(
      .PORTS  (PORTS),
      .REGIONS(REGIONS),
      .DEPTH  (DEPTH),
      .SPACING(SPACING),
      .WIDTH  (WIDTH)
  ) dut (
      .i_clk   (i_clk),
      .i_en    (en),
      .i_we    (we),
      .i_region(region),
      .i_addr  (addr),
      .i_wdata (wdata),
      .o_rdata (rdata),
      .o_bank  (bank)
  );

  logic [WIDTH-1:0] model[REGIONS][DEPTH];
  int errors = 0;
  int checked = 0;
  int spill_checked = 0;
  int busy_pairs = 0;

  // Word index in the linear space, or -1 for a word kept in flops
  function automatic int bank_of(input int r, input int a);
    if (a >= SPACING) begin
      return -1;
    end
    return (r * SPACING + a) / BANK_DEPTH;
  endfunction

  function automatic int pick_addr();
    // Half of the accesses go near the region ends, where banks and spill words change
    if ($urandom_range(1)) begin
      return DEPTH - 1 - $urandom_range(40);
    end
    return $urandom_range(DEPTH - 1);
  endfunction

  initial begin
    bit read_pending[PORTS];
    int read_region[PORTS];
    int read_addr[PORTS];
    logic [WIDTH-1:0] read_expected[PORTS];
    void'($urandom(SEED));
    o_done = 1'b0;
    en = '0;
    we = '0;
    region = '0;
    addr = '0;
    wdata = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      automatic int used[$] = {};
      automatic bit fill = (cycle < DEPTH * REGIONS);
      @(negedge i_clk);

      // Read data of the previous cycle
      for (int port = 0; port < PORTS; port++) begin
        if (read_pending[port]) begin
          checked++;
          if (read_addr[port] >= SPACING) begin
            spill_checked++;
          end
          if (rdata[port] !== read_expected[port]) begin
            errors++;
            if (errors < 10) begin
              $display("ERROR pool port %0d region %0d word %0d: read %h, expected %h", port,
                       read_region[port], read_addr[port], rdata[port], read_expected[port]);
            end
          end
        end
        read_pending[port] = 1'b0;
      end

      // New accesses, each port in a bank of its own
      for (int port = 0; port < PORTS; port++) begin
        automatic int r;
        automatic int a;
        automatic int b;
        // Every word is written once first, through port 0
        if (fill) begin
          r = cycle / DEPTH;
          a = cycle % DEPTH;
        end else begin
          r = $urandom_range(REGIONS - 1);
          a = pick_addr();
        end
        b = bank_of(r, a);
        en[port] = fill ? (port == 0) : ($urandom_range(3) != 0);
        we[port] = fill || $urandom_range(1);
        if (b >= 0) begin
          foreach (used[i]) begin
            if (used[i] == b) begin
              en[port] = 1'b0;
            end
          end
        end
        region[port] = REGION_W'(r);
        addr[port]   = ADDR_W'(a);
        wdata[port]  = {$urandom, $urandom};
        if (en[port]) begin
          if (b >= 0) begin
            used.push_back(b);
          end
          if (!we[port]) begin
            read_pending[port] = 1'b1;
            read_region[port] = r;
            read_addr[port] = a;
            read_expected[port] = model[r][a];
          end
        end
      end
      if (used.size() > 1) begin
        busy_pairs++;
      end

      // A read sees the word as it was before this cycle's writes
      @(posedge i_clk);
      for (int port = 0; port < PORTS; port++) begin
        if (en[port] && we[port]) begin
          model[region[port]][addr[port]] = wdata[port];
        end
      end
    end
    @(negedge i_clk);
    en = '0;
    if (checked == 0 || (DEPTH > SPACING && spill_checked == 0) || (PORTS > 1 && busy_pairs == 0)) begin
      errors++;
      $display("ERROR pool: %0d reads, %0d spill reads, %0d cycles with two banks busy", checked,
               spill_checked, busy_pairs);
    end
    $display("pool %0d regions of %0d words, %0d ports: %0d reads checked, %0d of spill words",
             REGIONS, DEPTH, PORTS, checked, spill_checked);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule

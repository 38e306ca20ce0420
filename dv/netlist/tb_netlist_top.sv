// Netlist of the one-branch vb_top from unknown state: known control outputs, registers and tables
`timescale 1ns / 10ps

module tb_netlist_top;

  localparam int RESET_CYCLES = 8;
  localparam int UNKNOWN_INPUT_CYCLES = 4;
  localparam int RUN_CYCLES = 200;
  localparam int ACCESS_WAIT_LIMIT = 4;
  localparam int REGISTERS = 52;
  localparam int TABLES = 6;
  localparam realtime SAMPLE_DELAY = 0.5;

  typedef enum logic [1:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef struct packed {
    logic [15:0]     address;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } register_t;

  typedef struct packed {
    logic [15:0] base;
    logic [15:0] words;
    logic [31:0] mask;
  } table_t;

  // Register map of the one-branch build, typed in from the specification's table
  register_t registers[REGISTERS] = '{
      '{16'h0000, ACCESS_RO, 32'h5642_4F46, 32'h0},  // ID
      '{16'h0004, ACCESS_RO, 32'h0030_2001, 32'h0},  // BUILD
      '{16'h0008, ACCESS_RO, 32'h0000_0100, 32'h0},  // VERSION
      '{16'h0010, ACCESS_RW, 32'h0000_0000, 32'h0000_0F3F},  // CTRL
      '{16'h0014, ACCESS_RO, 32'h0000_0001, 32'h0},  // STATUS
      '{16'h0018, ACCESS_W1C, 32'h0000_0000, 32'h0000_0007},  // IRQ_STATUS
      '{16'h001C, ACCESS_RW, 32'h0000_0000, 32'h0000_0007},  // IRQ_ENABLE
      '{16'h0020, ACCESS_RW, 32'h2000_3000, 32'h3FFF_3F3F},  // EST_CTRL
      '{16'h0024, ACCESS_RW, 32'h0000_0000, 32'hFFFF_FFFF},  // TAP_THRESH
      '{16'h0028, ACCESS_RW, 32'h0000_0000, 32'hFFFF_FFFF},  // LSE_THRESH
      '{16'h002C, ACCESS_RW, 32'h0000_0100, 32'h0000_0FFF},  // DD_CTRL
      '{16'h0030, ACCESS_RW, 32'h0000_0408, 32'h0000_FF0F},  // ACQ_CTRL
      '{16'h0034, ACCESS_RW, 32'h0804_0A00, 32'hFFFF_FFFF},  // LOCK_CTRL
      '{16'h0038, ACCESS_RW, 32'h0000_0804, 32'h0000_1F1F},  // CFO_LOOP
      '{16'h003C, ACCESS_RW, 32'h0000_0A06, 32'h0000_1F1F},  // SFO_LOOP
      '{16'h0040, ACCESS_RW, 32'h0010_0010, 32'h0FFF_0FFF},  // WIN_CTRL
      '{16'h0044, ACCESS_RW, 32'h0000_0000, 32'h0000_003F},  // SCALE
      '{16'h0048, ACCESS_RW, 32'h0000_35EE, 32'h0000_FFFF},  // TPS_SYNC
      '{16'h004C, ACCESS_RW, 32'h0000_0000, 32'h007F_00FF},  // TABLE_SIZE
      '{16'h0050, ACCESS_RW, 32'h0000_0004, 32'h0000_000F},  // NOISE_CTRL
      '{16'h0054, ACCESS_RW, 32'h0000_0000, 32'hFFFF_FFFF},  // DD_TAP_THRESH
      '{16'h0058, ACCESS_RW, 32'h0000_0000, 32'hFFFF_FFFF},  // DD_LSE_THRESH
      '{16'h005C, ACCESS_RW, 32'h0000_0000, 32'hFFFF_FFFF},  // FALLBACK
      '{16'h0060, ACCESS_RO, 32'h0000_0000, 32'h0},  // TPS_BITS0
      '{16'h0064, ACCESS_RO, 32'h0000_0000, 32'h0},  // TPS_BITS1
      '{16'h0068, ACCESS_RO, 32'h0000_0000, 32'h0},  // TPS_BITS2
      '{16'h006C, ACCESS_RO, 32'h0000_0000, 32'h0},  // TPS_MASK0
      '{16'h0070, ACCESS_RO, 32'h0000_0000, 32'h0},  // TPS_MASK1
      '{16'h0074, ACCESS_RO, 32'h0000_0000, 32'h0},  // TPS_MASK2
      '{16'h0078, ACCESS_RO, 32'h0000_0000, 32'h0},  // FRAME
      '{16'h0080, ACCESS_RO, 32'h0000_0000, 32'h0},  // MER
      '{16'h0084, ACCESS_RO, 32'h0000_0000, 32'h0},  // OCC_LAST
      '{16'h0088, ACCESS_RO, 32'h0000_0000, 32'h0},  // OCC_PEAK
      '{16'h008C, ACCESS_RW, 32'h0000_0007, 32'h0000_000F},  // LOCK_VOTE
      '{16'h0090, ACCESS_RO, 32'h0000_0000, 32'h0},  // CNT_SYMBOLS
      '{16'h0094, ACCESS_RO, 32'h0000_0000, 32'h0},  // CNT_DROP
      '{16'h0098, ACCESS_RO, 32'h0000_0000, 32'h0},  // CNT_SLIP
      '{16'h009C, ACCESS_RO, 32'h0000_0000, 32'h0},  // CNT_SAT
      '{16'h00A0, ACCESS_RO, 32'h0000_0000, 32'h0},  // CNT_LOSS
      '{16'h00A4, ACCESS_WO, 32'h0000_0000, 32'h0000_0001},  // CNT_CLEAR
      '{16'h00A8, ACCESS_RO, 32'h0000_0000, 32'h0},  // TAP_STAT0
      '{16'h00AC, ACCESS_RO, 32'h0000_0000, 32'h0},  // TAP_STAT1
      '{16'h00B0, ACCESS_RO, 32'h0000_0000, 32'h0},  // CFO
      '{16'h00B4, ACCESS_RO, 32'h0000_0000, 32'h0},  // SFO
      '{16'h00B8, ACCESS_RO, 32'h0000_0000, 32'h0},  // WINDOW
      '{16'h00BC, ACCESS_RO, 32'h0000_0010, 32'h0},  // TAU_C
      '{16'h00C0, ACCESS_RW, 32'h0000_0000, 32'h0000_0001},  // SNAP_CTRL
      '{16'h00C4, ACCESS_RO, 32'h0000_0000, 32'h0},  // SNAP_INFO0
      '{16'h00C8, ACCESS_RO, 32'h0000_0000, 32'h0},  // SNAP_INFO1
      '{16'h00CC, ACCESS_RO, 32'h0000_0000, 32'h0},  // CNT_FALLBACK
      '{16'h00D0, ACCESS_RO, 32'h0000_0000, 32'h0},  // CNT_ALIAS
      '{16'h00D4, ACCESS_RO, 32'h0000_0000, 32'h0}  // CNT_ALIAS_WIN
  };

  // Writable table windows, the sign table in macros and the others in flops
  table_t tables[TABLES] = '{
      '{16'h1000, 16'd214, 32'hFFFF_FFFF},  // reference signs
      '{16'h1400, 16'd177, 32'h0000_1FFF},  // continual-pilot positions
      '{16'h1800, 16'd68, 32'h0000_1FFF},  // TPS positions
      '{16'h1C00, 16'd256, 32'h0000_FFFF},  // coefficients
      '{16'h2000, 16'd33, 32'h0003_FFFF},  // subtraction kernel
      '{16'h2400, 16'd64, 32'h0000_FFFF}  // inverse interpolator gain
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int accesses = 0;
  int errors = 0;
  logic checking = 1'b0;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic [31:0] m_axis_tuser;
  logic m_axis_tlast;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic lock;
  logic mode;
  logic [1:0] guard;
  logic irq;

  always #1 clk = !clk;

  vb_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(s_axis_tvalid),
      .o_s_axis_tready(s_axis_tready),
      .i_s_axis_tdata (s_axis_tdata),
      .o_m_axis_tvalid(m_axis_tvalid),
      .i_m_axis_tready(m_axis_tready),
      .o_m_axis_tdata (m_axis_tdata),
      .o_m_axis_tuser (m_axis_tuser),
      .o_m_axis_tlast (m_axis_tlast),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_lock         (lock),
      .o_mode         (mode),
      .o_guard        (guard),
      .o_irq          (irq)
  );

  function automatic void fail(string what);
    $display("ERROR %s at cycle %0d", what, cycle);
    errors++;
  endfunction

  // Control outputs, checked half a cycle after every falling edge. A change
  // in the set of unknown outputs is printed once, and every cycle with one
  // counts as an error.
  string unknown_last = "";

  always @(negedge clk) begin
    string unknown;
    #(SAMPLE_DELAY);
    cycle <= cycle + 1;
    if (checking) begin
      unknown = "";
      if ($isunknown(s_axis_tready)) unknown = {unknown, " o_s_axis_tready"};
      if ($isunknown(m_axis_tvalid)) unknown = {unknown, " o_m_axis_tvalid"};
      if ($isunknown(m_axis_tlast)) unknown = {unknown, " o_m_axis_tlast"};
      if ($isunknown(pready)) unknown = {unknown, " o_pready"};
      if ($isunknown(pslverr)) unknown = {unknown, " o_pslverr"};
      if ($isunknown(lock)) unknown = {unknown, " o_lock"};
      if ($isunknown(mode)) unknown = {unknown, " o_mode"};
      if ($isunknown(guard)) unknown = {unknown, " o_guard"};
      if ($isunknown(irq)) unknown = {unknown, " o_irq"};
      if (unknown != unknown_last) begin
        if (unknown == "") $display("control outputs known from cycle %0d", cycle);
        else $display("ERROR unknown control outputs from cycle %0d:%s", cycle, unknown);
      end
      unknown_last = unknown;
      if (unknown != "") errors++;
      if (m_axis_tvalid === 1'b1) fail("output carrier without any input");
    end
  end

  // One APB access with its setup and access phases, then an idle cycle
  task automatic apb(input logic write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic slverr);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #(SAMPLE_DELAY);
      if (pready === 1'b1) break;
      if (pready !== 1'b0) fail("o_pready unknown in an access");
      waits++;
      if (waits > ACCESS_WAIT_LIMIT) $fatal(1, "no o_pready for 0x%04h", address);
      @(negedge clk);
    end
    if (waits != 1) fail($sformatf("%0d wait states for 0x%04h, expected 1", waits, address));
    rdata  = prdata;
    slverr = pslverr;
    if ($isunknown(slverr)) fail($sformatf("o_pslverr unknown for 0x%04h", address));
    if (!write && $isunknown(rdata)) fail($sformatf("o_prdata 0x%08h for 0x%04h", rdata, address));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    accesses++;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b0, address, 32'h0, 4'h0, rdata, slverr);
    if (slverr !== 1'b0) fail($sformatf("%s: read of 0x%04h refused", what, address));
    else if (rdata !== expected) begin
      fail($sformatf("%s: 0x%04h reads 0x%08h, expected 0x%08h", what, address, rdata, expected));
    end
  endtask

  task automatic expect_refused(input logic write, input logic [15:0] address, input string what);
    logic [31:0] rdata;
    logic slverr;
    apb(write, address, 32'hFFFF_FFFF, 4'hF, rdata, slverr);
    if (slverr !== 1'b1) fail($sformatf("%s: access to 0x%04h not refused", what, address));
    if (!write && rdata !== 32'h0) fail($sformatf("%s: refused read gives 0x%08h", what, rdata));
  endtask

  task automatic write(input logic [15:0] address, input logic [31:0] data,
                       input logic [3:0] strobe);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, address, data, strobe, rdata, slverr);
    if (slverr !== 1'b0) fail($sformatf("write of 0x%08h to 0x%04h refused", data, address));
  endtask

  // Fields written above their limits are stored as the limit
  function automatic logic [31:0] clamp(logic [15:0] address, logic [31:0] value);
    case (address)
      16'h0020: begin
        if (value[5:0] > 6'd32) value[5:0] = 6'd32;
        if (value[13:8] > 6'd48) value[13:8] = 6'd48;
        if (value[29:16] > 14'd8192) value[29:16] = 14'd8192;
      end
      16'h002C: begin
        if (value[11:8] == 4'd0) value[11:8] = 4'd1;
        else if (value[11:8] > 4'd12) value[11:8] = 4'd12;
      end
      16'h0030: if (value[3:0] > 4'd8) value[3:0] = 4'd8;
      16'h004C: begin
        if (value[7:0] > 8'd177) value[7:0] = 8'd177;
        if (value[22:16] > 7'd68) value[22:16] = 7'd68;
      end
      default:  ;
    endcase
    return value;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] current, logic [31:0] data, logic [3:0] strobe,
                                        logic [15:0] address, logic [31:0] mask);
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      if (strobe[byte_index]) current[8*byte_index+:8] = data[8*byte_index+:8];
    end
    return clamp(address, current & mask);
  endfunction

  task automatic check_reset_values(input string what);
    register_t spec;
    foreach (registers[n]) begin
      spec = registers[n];
      expect_read(spec.address, spec.reset, what);
    end
  endtask

  // Ports that must be closed in reset, whatever the inputs
  function automatic void check_in_reset();
    if (s_axis_tready !== 1'b0) fail("o_s_axis_tready not low in reset");
    if (m_axis_tvalid !== 1'b0) fail("o_m_axis_tvalid not low in reset");
    if (pready !== 1'b0) fail("o_pready not low in reset");
  endfunction

  task automatic reset_with_unknown_inputs(input int unknown_cycles);
    checking = 1'b0;
    rst_n = 1'b0;
    s_axis_tvalid = 1'bx;
    s_axis_tdata = 'x;
    m_axis_tready = 1'bx;
    psel = 1'bx;
    penable = 1'bx;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
    repeat (unknown_cycles) begin
      @(negedge clk);
      check_in_reset();
    end

    // Inputs settle for the rest of reset
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    repeat (RESET_CYCLES - unknown_cycles) begin
      @(negedge clk);
      check_in_reset();
    end
    rst_n = 1'b1;
    checking = 1'b1;
  endtask

  initial begin
    logic [31:0] value;
    logic [31:0] written;
    logic [31:0] rdata;
    logic slverr;
    register_t spec;
    table_t window;
    logic [31:0] keep;
    logic [3:0] strobe;
    logic [15:0] address;
    int word;
    int start_cycle;

    // Reset from unknown state
    reset_with_unknown_inputs(UNKNOWN_INPUT_CYCLES);
    check_reset_values("after reset from unknown state");
    $display("reset values read at cycle %0d", cycle);

    // Identification registers refuse writes and keep their value
    foreach (registers[n]) begin
      spec = registers[n];
      if (spec.access != ACCESS_RO || spec.address > 16'h0008) continue;
      expect_refused(1'b1, spec.address, "read-only");
      expect_read(spec.address, spec.reset, "after a refused write");
    end
    expect_refused(1'b0, 16'h0002, "unaligned");
    expect_refused(1'b0, 16'h000C, "unmapped");

    // Read-write registers with the receiver stopped: all ones, zero, a random
    // value and one random byte strobe. CTRL.ENABLE stays 0 and SNAP_CTRL is left out.
    foreach (registers[n]) begin
      spec = registers[n];
      if (spec.access != ACCESS_RW || spec.address == 16'h00C0) continue;
      keep  = (spec.address == 16'h0010) ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
      value = spec.reset;
      for (int pass = 0; pass < 4; pass++) begin
        case (pass)
          0: written = 32'hFFFF_FFFF;
          1: written = 32'h0;
          default: written = $urandom();
        endcase
        written &= keep;
        strobe = (pass == 3) ? 4'(1 << $urandom_range(0, 3)) : 4'hF;
        write(spec.address, written, strobe);
        value = merge(value, written, strobe, spec.address, spec.mask);
        expect_read(spec.address, value, $sformatf("after writing 0x%08h strobe %b", written, strobe
                    ));
      end
    end

    // Interrupt status with nothing pending, counter clear
    write(16'h0018, 32'hFFFF_FFFF, 4'hF);
    expect_read(16'h0018, 32'h0, "IRQ_STATUS after a clearing write");
    write(16'h00A4, 32'h1, 4'hF);
    expect_read(16'h00A4, 32'h0, "CNT_CLEAR");

    // Table words at both ends of every window and one between
    foreach (tables[n]) begin
      window = tables[n];
      for (int k = 0; k < 3; k++) begin
        word = (k == 0) ? 0 : (k == 1) ? int'(window.words) / 2 : int'(window.words) - 1;
        address = window.base + 16'(4 * word);
        written = $urandom();
        if (window.base == 16'h1400) written = 32'(3 * $urandom_range(0, 2272));
        if (window.base == 16'h1800) written = 32'($urandom_range(0, 6816));
        write(address, written, 4'hF);
        expect_read(address, written & window.mask, "table word");
      end
    end
    expect_refused(1'b1, 16'h1400, "continual pilot off the grid");
    expect_refused(1'b1, 16'h1800, "TPS position above 6,816");

    // Second reset from a state away from reset
    reset_with_unknown_inputs(0);
    check_reset_values("after a second reset");

    // Receiver enabled without input
    write(16'h0010, 32'h1, 4'hF);
    start_cycle = cycle;
    while (cycle - start_cycle < RUN_CYCLES) begin
      apb(1'b0, 16'h0014, 32'h0, 4'h0, rdata, slverr);
      if (slverr !== 1'b0 || rdata[0] !== 1'b0)
        fail($sformatf("STATUS 0x%08h while enabled", rdata));
    end
    expect_refused(1'b0, 16'h1000, "table read while running");

    if (errors != 0) $fatal(1, "FAIL netlist vb_top: %0d errors", errors);
    $display("PASS netlist vb_top: %0d accesses, %0d cycles, control outputs known after reset",
             accesses, cycle);
    $finish;
  end

endmodule

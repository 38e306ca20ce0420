// Tap statistics and snapshot completion of vb_regs against a model written from the register map
module tb_regs_stat;
  import vb_pkg::*;
  import vb_regs_pkg::*;

  localparam int NUM_BRANCHES = 2;
  localparam int CYCLES = 200_000;
  localparam int WATCHDOG_CYCLES = 2 * CYCLES;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // Receiver side
  logic [TAP_W-1:0] tap_cap_active;
  logic symbol_out;
  logic [NUM_BRANCHES-1:0] search_done;
  logic [NUM_BRANCHES-1:0] search_grid;
  logic [NUM_BRANCHES-1:0][TAP_W-1:0] search_taps;
  logic [NUM_BRANCHES-1:0][ITER_W-1:0] search_iterations;
  logic [NUM_BRANCHES-1:0] snap_done;
  logic [NUM_BRANCHES-1:0][TAP_W-1:0] snap_count;
  logic [NUM_BRANCHES-1:0][EXP_W-1:0] snap_exp;
  logic [TAG_W-1:0] snap_tag;
  logic [NUM_BRANCHES-1:0] snap_req;

  vb_regs #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_bus_open         (1'b1),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .i_pstrb            (pstrb),
      .i_pprot            (3'd0),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .i_stopped          (1'b1),
      .i_lock             (1'b0),
      .i_mode             (MODE_2K),
      .i_guard            (guard_e'(2'd0)),
      .i_mode_valid       (1'b0),
      .i_frame_sync       (1'b0),
      .i_est_mode_active  (EST_2D),
      .i_dd_active        (1'b0),
      .i_acq_state        ('0),
      .i_branch_ok        ('0),
      .i_sym_in_frame     ('0),
      .i_frame_cnt        ('0),
      .i_mer              ('0),
      .i_mer_tag          ('0),
      .i_mer_valid        (1'b0),
      .i_occ_last         ('0),
      .i_occ_valid        (1'b0),
      .i_cfo              ('0),
      .i_sfo              ('0),
      .i_window           ('0),
      .i_tau_c            ('0),
      .i_tap_cap_active   (tap_cap_active),
      .i_search_done      (search_done),
      .i_search_grid      (search_grid),
      .i_search_taps      (search_taps),
      .i_search_iterations(search_iterations),
      .i_search_fallback  ('0),
      .i_evt_lock_loss    (1'b0),
      .i_evt_drop         (1'b0),
      .i_evt_slip         (1'b0),
      .i_evt_sat          (1'b0),
      .i_sat_count        ('0),
      .i_evt_symbol_out   (symbol_out),
      .i_evt_alias_done   (1'b0),
      .i_evt_alias_wins   (1'b0),
      .i_tps_valid        (1'b0),
      .i_tps_bits         ('0),
      .i_tps_mask         ('0),
      .i_snap_wr          ('0),
      .i_snap_index       ('0),
      .i_snap_delay       ('0),
      .i_snap_value       ('0),
      .i_snap_count       (snap_count),
      .i_snap_exp         (snap_exp),
      .i_snap_tag         (snap_tag),
      .i_snap_done        (snap_done),
      .o_snap_req         (snap_req)
  );

  // Model state, one update per clock edge from what the register file sees
  typedef struct {
    int sum_taps;
    int sum_iterations;
    int taps;
    int iterations;
    int taps_peak;
    int iterations_peak;
  } stat_t;

  stat_t stat[NUM_BRANCHES];
  bit pending;
  bit ready;
  bit taken[NUM_BRANCHES];
  int captured_count[NUM_BRANCHES];
  int captured_exp[NUM_BRANCHES];
  int captured_tag[NUM_BRANCHES];
  int shown_count[NUM_BRANCHES];
  int shown_exp[NUM_BRANCHES];
  int shown_tag[NUM_BRANCHES];
  bit setup_seen;
  int errors = 0;
  int checks = 0;

  // What the run reached, so that a pass is not vacuous
  int swaps = 0;
  int empty_by_cap = 0;
  int peak_rises = 0;
  int clears = 0;

  function automatic logic [31:0] stat_word(int branch);
    return {
      1'b0,
      7'(stat[branch].iterations_peak),
      1'b0,
      7'(stat[branch].taps_peak),
      1'b0,
      7'(stat[branch].iterations),
      1'b0,
      7'(stat[branch].taps)
    };
  endfunction

  function automatic logic [31:0] info_word(int branch);
    return {16'(shown_tag[branch]), 2'b0, 6'(shown_exp[branch]), 2'b0, 6'(shown_count[branch])};
  endfunction

  function automatic logic [31:0] expected(logic [15:0] address);
    case (address)
      REG_TAP_STAT0: return stat_word(0);
      REG_TAP_STAT1: return stat_word(1);
      REG_SNAP_INFO0: return info_word(0);
      REG_SNAP_INFO1: return info_word(1);
      default: return {30'd0, ready, pending};
    endcase
  endfunction

  always @(posedge clk) begin
    bit first;
    bit clear;
    bit request;
    bit all_taken;
    bit report[NUM_BRANCHES];
    int count_in;

    first = psel && penable && setup_seen;
    setup_seen <= psel && !penable && rst_n;
    clear   = first && pwrite && paddr == REG_CNT_CLEAR && pstrb[0] && pwdata[0];
    request = first && pwrite && paddr == REG_SNAP_CTRL && pstrb[0] && pwdata[0];

    if (!rst_n) begin
      foreach (stat[b]) stat[b] = '{0, 0, 0, 0, 0, 0};
      pending = 0;
      ready   = 0;
      foreach (taken[b]) begin
        taken[b] = 0;
        captured_count[b] = 0;
        captured_exp[b] = 0;
        captured_tag[b] = 0;
        shown_count[b] = 0;
        shown_exp[b] = 0;
        shown_tag[b] = 0;
      end
    end else begin
      // Statistics
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if (clear) begin
          stat[b].taps_peak = 0;
          stat[b].iterations_peak = 0;
          clears++;
        end
        if (symbol_out) begin
          stat[b].taps = stat[b].sum_taps;
          stat[b].iterations = stat[b].sum_iterations;
          if (stat[b].sum_taps > stat[b].taps_peak) begin
            stat[b].taps_peak = stat[b].sum_taps;
            peak_rises++;
          end
          if (stat[b].sum_iterations > stat[b].iterations_peak) begin
            stat[b].iterations_peak = stat[b].sum_iterations;
          end
          stat[b].sum_taps = 0;
          stat[b].sum_iterations = 0;
        end else if (search_done[b] && search_grid[b]) begin
          stat[b].sum_taps = int'(search_taps[b]);
          stat[b].sum_iterations = int'(search_iterations[b]);
        end else if (search_done[b]) begin
          stat[b].sum_taps += int'(search_taps[b]);
          stat[b].sum_iterations += int'(search_iterations[b]);
        end
      end

      // Snapshot: reports, then the swap when every branch has one, and a
      // new request wins over the swap of its own cycle
      all_taken = 1;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        report[b] = pending && !taken[b] && (snap_done[b] || (symbol_out && tap_cap_active == '0));
        if (report[b]) begin
          count_in = snap_done[b] ? int'(snap_count[b]) : 0;
          captured_count[b] = count_in;
          captured_exp[b] = (count_in != 0) ? int'(snap_exp[b]) : 0;
          captured_tag[b] = int'(snap_tag);
          if (!snap_done[b]) empty_by_cap++;
        end
        all_taken &= taken[b] || report[b];
      end
      if (request) begin
        pending = 1;
        ready   = 0;
        foreach (taken[b]) taken[b] = 0;
      end else if (pending && all_taken) begin
        pending = 0;
        ready   = 1;
        foreach (taken[b]) begin
          taken[b] = 0;
          shown_count[b] = captured_count[b];
          shown_exp[b] = captured_exp[b];
          shown_tag[b] = captured_tag[b];
        end
        swaps++;
      end else begin
        foreach (taken[b]) taken[b] |= report[b];
      end
    end
  end

  // The request lines show which branches still owe a list
  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if (snap_req[b] != (pending && !taken[b])) begin
          $display("ERROR: o_snap_req[%0d] is %0d, the model needs %0d", b, snap_req[b],
                   pending && !taken[b]);
          errors++;
        end
      end
    end
  end

  // APB master, one access at a time, values compared with the model at the
  // first access cycle
  task automatic access (input bit write, input logic [15:0] address, input logic [31:0] data);
    logic [31:0] want;
    psel   = 1'b1;
    pwrite = write;
    paddr  = address;
    pwdata = data;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    want = expected(address);
    @(negedge clk);
    if (!pready) $fatal(1, "no pready in the second access cycle");
    if (pslverr) begin
      $display("ERROR: pslverr at 0x%04h", address);
      errors++;
    end
    if (!write) begin
      checks++;
      if (prdata != want) begin
        $display("ERROR: 0x%04h reads 0x%08h, the model gives 0x%08h", address, prdata, want);
        errors++;
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Receiver events, a search never ends in the cycle a symbol leaves. A
  // symbol runs at most one grid search and then one decision-directed search
  // per branch, and a grid search may also follow a discarded symbol's
  // searches.
  int searches_since_grid[NUM_BRANCHES];

  always @(negedge clk) begin
    symbol_out  <= 1'b0;
    search_done <= '0;
    snap_done   <= '0;
    if (rst_n) begin
      if ($urandom_range(99) < 2) begin
        symbol_out <= 1'b1;
        foreach (searches_since_grid[b]) searches_since_grid[b] = 0;
      end else begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          if ($urandom_range(99) < 4) begin
            bit grid = ($urandom_range(1) != 0) || searches_since_grid[b] != 1;
            search_done[b] <= 1'b1;
            search_grid[b] <= grid;
            search_taps[b] <= TAP_W'($urandom_range(32));
            search_iterations[b] <= ITER_W'($urandom_range(48));
            searches_since_grid[b] = grid ? 1 : 2;
          end
        end
      end
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if ($urandom_range(99) < 3) begin
          snap_done[b]  <= 1'b1;
          snap_count[b] <= TAP_W'($urandom_range(32));
          snap_exp[b]   <= EXP_W'($urandom);
        end
      end
      if ($urandom_range(999) < 5) tap_cap_active <= ($urandom_range(1) != 0) ? '0 : TAP_W'(8);
      snap_tag <= TAG_W'($urandom);
    end
  end

  initial begin
    logic [15:0] readable[5] = '{
        REG_TAP_STAT0,
        REG_TAP_STAT1,
        REG_SNAP_INFO0,
        REG_SNAP_INFO1,
        REG_SNAP_CTRL
    };
    int cycles;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    tap_cap_active = TAP_W'(8);
    search_grid = '0;
    search_taps = '0;
    search_iterations = '0;
    snap_count = '0;
    snap_exp = '0;
    snap_tag = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Reset values, then random traffic with reads, clears and requests
    foreach (readable[r]) access (1'b0, readable[r], '0);
    cycles = 0;
    while (cycles < CYCLES) begin
      case ($urandom_range(
          19
      ))
        0: access (1'b1, REG_CNT_CLEAR, 32'h1);
        1, 2: access (1'b1, REG_SNAP_CTRL, 32'h1);
        default: access (1'b0, readable[$urandom_range(4)], '0);
      endcase
      repeat ($urandom_range(6)) @(negedge clk);
      cycles += 8;
    end

    // Reset in traffic returns everything, with an access in the first cycle after it
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    foreach (readable[r]) access (1'b0, readable[r], '0);

    $display(
        "%0d reads checked, %0d swaps, %0d empty reports at TAP_CAP 0, %0d peak rises, %0d clears",
        checks, swaps, empty_by_cap, peak_rises, clears);
    if (swaps < 100 || empty_by_cap < 20 || peak_rises < 20 || clears < 100) begin
      $display("ERROR: the run did not reach every case");
      errors++;
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

endmodule

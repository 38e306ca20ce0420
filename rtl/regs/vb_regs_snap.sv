// Channel snapshot, double-buffered per branch
//
// Each branch's tap estimator writes its tap list into the bank that APB does
// not read, and the banks swap only when every branch has reported its list
// complete, so a read never sees a half-written list. A branch that has
// reported is not asked again for the same request. A symbol that leaves
// without a tap search counts as an empty report from every branch. Values are
// rounded from 18 to 16 bits as they are written.
module vb_regs_snap
  import vb_pkg::*;
  import vb_regs_pkg::*;
#(
    parameter int NUM_BRANCHES = 1,
    localparam int BRANCH_W = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request and status
    input  logic                    i_req,
    output logic                    o_pending,
    output logic                    o_ready,
    output logic [NUM_BRANCHES-1:0] o_need,

    // Tap lists from the estimators
    input logic    [NUM_BRANCHES-1:0]                   i_snap_wr,
    input logic    [NUM_BRANCHES-1:0][SNAP_INDEX_W-1:0] i_snap_index,
    input logic    [NUM_BRANCHES-1:0][SNAP_DELAY_W-1:0] i_snap_delay,
    input cplx18_t [NUM_BRANCHES-1:0]                   i_snap_value,
    input logic    [NUM_BRANCHES-1:0][       TAP_W-1:0] i_snap_count,
    input logic    [NUM_BRANCHES-1:0][       EXP_W-1:0] i_snap_exp,
    input logic    [       TAG_W-1:0]                   i_snap_tag,
    input logic    [NUM_BRANCHES-1:0]                   i_snap_done,
    input logic                                         i_no_taps,

    // APB read, data the cycle after the strobe
    input  logic                          i_rd,
    input  logic [    BRANCH_W-1:0]       i_rd_branch,
    input  logic [  SNAP_INDEX_W:0]       i_rd_word,
    output logic [            31:0]       o_rdata,
    output logic [NUM_BRANCHES-1:0][31:0] o_info
);

  localparam int ENTRY_W = SNAP_DELAY_W + 2 * SNAP_VALUE_W;
  localparam logic signed [SNAP_VALUE_W-1:0] VALUE_MAX = (1 <<< (SNAP_VALUE_W - 1)) - 1;

  typedef struct packed {
    logic [SNAP_DELAY_W-1:0]        delay;
    logic signed [SNAP_VALUE_W-1:0] im;
    logic signed [SNAP_VALUE_W-1:0] re;
  } entry_t;

  logic                                 pending_r;
  logic                                 pending_nxt;
  logic                                 ready_r;
  logic                                 ready_nxt;
  logic                                 bank_r;
  logic                                 bank_nxt;
  logic   [NUM_BRANCHES-1:0]            done_r;
  logic   [NUM_BRANCHES-1:0]            done_nxt;
  logic   [NUM_BRANCHES-1:0]            done_set;
  logic   [NUM_BRANCHES-1:0]            report;
  logic   [NUM_BRANCHES-1:0][TAP_W-1:0] count_r;
  logic   [NUM_BRANCHES-1:0][TAP_W-1:0] count_in;
  logic   [NUM_BRANCHES-1:0][EXP_W-1:0] exp_r;
  logic   [NUM_BRANCHES-1:0][EXP_W-1:0] exp_in;
  logic   [NUM_BRANCHES-1:0][TAG_W-1:0] tag_r;
  logic   [NUM_BRANCHES-1:0][TAP_W-1:0] shown_count_r;
  logic   [NUM_BRANCHES-1:0][EXP_W-1:0] shown_exp_r;
  logic   [NUM_BRANCHES-1:0][TAG_W-1:0] shown_tag_r;
  logic                                 swap;
  logic                                 value_half_r;
  logic   [    BRANCH_W-1:0]            rd_branch_r;
  entry_t [NUM_BRANCHES-1:0]            wr_entry;
  entry_t [NUM_BRANCHES-1:0]            rd_entry;
  entry_t                               rd_sel;

  function automatic logic signed [SNAP_VALUE_W-1:0] round_value(
      input logic signed [MANT_W-1:0] value);
    logic signed [MANT_W:0] sum;
    logic signed [MANT_W-2:0] shifted;
    logic signed [SNAP_VALUE_W-1:0] rounded;
    sum = (MANT_W + 1)'(value) + (MANT_W + 1)'(2);
    shifted = (MANT_W - 1)'(sum >>> (MANT_W - SNAP_VALUE_W));
    rounded = shifted[SNAP_VALUE_W-1:0];
    if (shifted > (MANT_W - 1)'(VALUE_MAX)) begin
      rounded = VALUE_MAX;
    end else if (shifted < -(MANT_W - 1)'(VALUE_MAX)) begin
      rounded = -VALUE_MAX;
    end
    return rounded;
  endfunction

  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_entry
    assign wr_entry[branch].delay = i_snap_delay[branch];
    assign wr_entry[branch].re = round_value(i_snap_value[branch].re);
    assign wr_entry[branch].im = round_value(i_snap_value[branch].im);
  end

  // Request, completion and bank swap
  assign o_need = pending_r ? ~done_r : '0;
  assign report = o_need & (i_snap_done | {NUM_BRANCHES{i_no_taps}});

  // An empty list reads exponent 0
  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      count_in[branch] = i_snap_done[branch] ? i_snap_count[branch] : '0;
      exp_in[branch]   = (count_in[branch] != '0) ? i_snap_exp[branch] : '0;
    end
  end
  assign done_set = done_r | report;

  assign swap = pending_r && (done_set == '1);

  always_comb begin
    pending_nxt = pending_r;
    ready_nxt = ready_r;
    done_nxt = done_set;
    bank_nxt = bank_r;

    if (swap) begin
      pending_nxt = 1'b0;
      ready_nxt = 1'b1;
      bank_nxt = !bank_r;
      done_nxt = '0;
    end
    if (i_req) begin
      pending_nxt = 1'b1;
      ready_nxt = 1'b0;
      done_nxt = '0;
      bank_nxt = bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= 1'b0;
      ready_r       <= 1'b0;
      bank_r        <= 1'b0;
      done_r        <= '0;
      count_r       <= '0;
      exp_r         <= '0;
      tag_r         <= '0;
      shown_count_r <= '0;
      shown_exp_r   <= '0;
      shown_tag_r   <= '0;
    end else begin
      pending_r <= pending_nxt;
      ready_r   <= ready_nxt;
      bank_r    <= bank_nxt;
      done_r    <= done_nxt;
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        if (report[branch]) begin
          count_r[branch] <= count_in[branch];
          exp_r[branch]   <= exp_in[branch];
          tag_r[branch]   <= i_snap_tag;
        end
      end
      if (swap && !i_req) begin
        shown_count_r <= count_r;
        shown_exp_r   <= exp_r;
        shown_tag_r   <= tag_r;
        for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
          if (report[branch]) begin
            shown_count_r[branch] <= count_in[branch];
            shown_exp_r[branch]   <= exp_in[branch];
            shown_tag_r[branch]   <= i_snap_tag;
          end
        end
      end
    end
  end

  // Tap list RAMs, one bank per half of the address space. Each list goes
  // into a register file even though it is under the wrapper's flop limit,
  // because 2,880 bits in flops with their write decode and read mux take
  // about 15,000 cells, eight times the area of the macro.
  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_branch
    vb_ram_1r1w #(
        .DEPTH    (2 * TAP_MAX),
        .WIDTH    (ENTRY_W),
        .FLOP_BITS(0)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (o_need[branch] && i_snap_wr[branch]),
        .i_wr_addr({!bank_r, i_snap_index[branch]}),
        .i_wr_data(wr_entry[branch]),
        .i_wr_mask('1),
        .i_rd_en  (i_rd),
        .i_rd_addr({bank_r, i_rd_word[SNAP_INDEX_W:1]}),
        .o_rd_data(rd_entry[branch])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      value_half_r <= i_rd_word[0];
      rd_branch_r  <= i_rd_branch;
    end
  end

  assign rd_sel  = rd_entry[rd_branch_r];
  assign o_rdata = value_half_r ? {rd_sel.im, rd_sel.re} : 32'(rd_sel.delay);

  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      o_info[branch] = {
        shown_tag_r[branch], 2'd0, shown_exp_r[branch], 2'd0, shown_count_r[branch]
      };
    end
  end

  assign o_pending = pending_r;
  assign o_ready   = ready_r;

  // Checks
`ifndef SYNTHESIS
  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_check
    ap_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report[branch] |-> int'(count_in[branch]) <= TAP_MAX)
    else
      $error(
          "vb_regs_snap: branch %0d tap count %0d above the limit", branch, i_snap_count[branch]
      );

    ap_write_in_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_need[branch] && i_snap_wr[branch] |-> int'(i_snap_index[branch]) < TAP_MAX)
    else $error("vb_regs_snap: branch %0d snapshot index out of range", branch);
  end

  ap_ready_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ready_r && pending_r))
  else $error("vb_regs_snap: ready and pending together");
`endif

endmodule

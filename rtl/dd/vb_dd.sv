// Decision-directed pseudo-pilot writer
//
// During the first equalization of the output symbol, vb_eq hands us every
// active carrier with its received value, H1, decision and reliability. We
// turn each into an LS value (pilot LS, y / x-hat through a reciprocal table,
// or H1 when the decision is weak) and write the symbol, four bins per beat,
// into the other transform-memory set in group order from carrier 0, with
// the guard groups last. Writes take only the cycles in which vb_eq leaves the
// shared client port free.
module vb_dd
  import vb_pkg::*;
  import vb_dd_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic           [NUM_BRANCHES-1:0] i_start,
    input  fft_mode_e                         i_mode,
    input  constellation_e                    i_constellation,
    input  logic           [       REL_W-1:0] i_rel_min,
    input  logic           [NUM_BRANCHES-1:0] i_wr_set,
    output logic                              o_busy,
    output logic           [NUM_BRANCHES-1:0] o_done,

    // Carriers of the first pass
    input  logic                             i_car_valid,
    output logic                             o_car_ready,
    input  logic          [   CARRIER_W-1:0] i_car_carrier,
    input  carrier_kind_e                    i_car_kind,
    input  logic                             i_car_last,
    input  decision_t                        i_car_decision,
    input  logic          [       REL_W-1:0] i_car_rel,
    input  cplx18_t       [NUM_BRANCHES-1:0] i_car_y,
    input  cplx18_t       [NUM_BRANCHES-1:0] i_car_h,

    // Reference signs
    output logic [CARRIER_W-6:0] o_sign_addr,
    input  logic [         31:0] i_sign_word,

    // Transform-memory client port, writes only
    input  logic    [NUM_BRANCHES-1:0] i_port_busy,
    output tm_req_t [NUM_BRANCHES-1:0] o_tm_req
);

  localparam int DELAY = 4;

  typedef enum logic {
    DD_IDLE = 1'b0,
    DD_RUN  = 1'b1
  } state_e;

  typedef cplx18_t [NUM_BRANCHES-1:0][3:0] group_t;

  // Job state
  state_e                                 state_r;
  state_e                                 state_nxt;
  fft_mode_e                              mode_r;
  constellation_e                         constellation_r;
  logic           [       REL_W-1:0]      rel_min_r;
  logic           [NUM_BRANCHES-1:0]      wr_set_r;
  logic           [     COUNT_W-1:0]      taken_r;
  logic           [     COUNT_W-1:0]      taken_nxt;
  logic           [    WRITES_W-1:0]      pushed_r;
  logic           [    WRITES_W-1:0]      pushed_nxt;
  logic           [    WRITES_W-1:0]      written_r;
  logic           [    WRITES_W-1:0]      written_nxt;
  logic           [     GROUP_W-1:0]      group_r;
  logic           [     GROUP_W-1:0]      group_nxt;
  logic           [       QUEUE_W:0]      pending_r;
  logic           [       QUEUE_W:0]      pending_nxt;
  logic                                   done_r;
  logic                                   done_nxt;

  // Mode constants
  logic           [     COUNT_W-1:0]      carrier_count;
  logic           [    WRITES_W-1:0]      group_count;
  logic           [     GROUP_W-1:0]      group_mask;
  logic           [     GROUP_W-1:0]      first_group;

  // Carrier stream
  logic                                   take;
  logic                                   take_push;
  logic                                   start;

  // Stage 0, input register
  logic                                   in_valid_r;
  carrier_kind_e                          in_kind_r;
  decision_t                              in_decision_r;
  logic                                   in_rel_ok_r;
  cplx18_t        [NUM_BRANCHES-1:0]      in_y_r;
  cplx18_t        [NUM_BRANCHES-1:0]      in_h_r;
  logic           [             1:0]      in_lane_r;
  logic           [             4:0]      in_bit_r;
  logic                                   in_push_r;

  // Stage 1, level indices and table entry
  logic                                   index_valid_r;
  logic signed    [     INDEX_W-1:0]      index_re_r;
  logic signed    [     INDEX_W-1:0]      index_im_r;
  recip_t                                 recip_r;
  logic                                   negate_r;
  select_e                                select_r;
  cplx18_t        [NUM_BRANCHES-1:0]      index_y_r;
  cplx18_t        [NUM_BRANCHES-1:0]      index_h_r;
  logic           [             1:0]      index_lane_r;
  logic                                   index_push_r;
  logic signed    [     INDEX_W-1:0]      index_re;
  logic signed    [     INDEX_W-1:0]      index_im;
  logic signed    [       OUT_W-1:0]      decision_re;
  logic signed    [       OUT_W-1:0]      decision_im;
  logic           [     INDEX_W-2:0]      magnitude_re;
  logic           [     INDEX_W-2:0]      magnitude_im;
  select_e                                select;

  // Stages 2 to 5, control beside the arithmetic
  logic           [       DELAY-1:0]      delay_valid_r;
  logic           [       DELAY-1:0]      delay_push_r;
  logic           [       DELAY-1:0][1:0] delay_lane_r;
  cplx18_t        [NUM_BRANCHES-1:0]      value;
  logic                                   value_valid;
  logic                                   value_push;
  logic           [             1:0]      value_lane;
  logic                                   pipe_busy;

  // Group assembly and write queue
  cplx18_t        [NUM_BRANCHES-1:0][2:0] lanes_r;
  group_t                                 push_data;
  group_t         [ QUEUE_DEPTH-1:0]      queue_r;
  logic           [     QUEUE_W-1:0]      queue_wr_r;
  logic           [     QUEUE_W-1:0]      queue_rd_r;
  logic           [       QUEUE_W:0]      queue_count_r;
  logic           [       QUEUE_W:0]      queue_count_nxt;
  logic                                   carrier_push;
  logic                                   guard_push;
  logic                                   push;
  logic                                   write;
  logic           [     QUEUE_W-1:0]      queue_rd_nxt;
  logic                                   can_write_r;
  logic                                   can_write_nxt;
  group_t                                 head_r;
  group_t                                 head_nxt;

  // Mode constants
  always_comb begin
    if (mode_r == MODE_8K) begin
      carrier_count = COUNT_W'(CARRIERS_8K);
      group_count   = WRITES_W'(FFT_N_MAX / 4);
      group_mask    = GROUP_W'(FFT_N_MAX / 4 - 1);
      first_group   = GROUP_W'((FFT_N_MAX - (CARRIERS_8K - 1) / 2) / 4);
    end else begin
      carrier_count = COUNT_W'(CARRIERS_2K);
      group_count   = WRITES_W'((1 << FFT_LOG2_2K) / 4);
      group_mask    = GROUP_W'((1 << FFT_LOG2_2K) / 4 - 1);
      first_group   = GROUP_W'(((1 << FFT_LOG2_2K) - (CARRIERS_2K - 1) / 2) / 4);
    end
  end

  // Carrier stream, taken only with room for every group already on its way
  assign start = i_start[0] && !o_busy && i_rst_n;
  assign o_car_ready = (state_r == DD_RUN) && (taken_r < carrier_count) &&
      ({1'b0, queue_count_r} + {1'b0, pending_r} < (QUEUE_W + 2)'(QUEUE_DEPTH));
  assign take = i_car_valid && o_car_ready;
  assign take_push = take && ((taken_r[1:0] == 2'd3) || (taken_r == carrier_count - 1'b1));
  assign o_sign_addr = taken_r[CARRIER_W-1:5];

  // Job sequence
  always_comb begin
    state_nxt   = state_r;
    taken_nxt   = taken_r;
    pushed_nxt  = pushed_r;
    written_nxt = written_r;
    group_nxt   = group_r;
    done_nxt    = 1'b0;
    if (start) begin
      state_nxt = DD_RUN;
      taken_nxt = '0;
      pushed_nxt = '0;
      written_nxt = '0;
      group_nxt   = (i_mode == MODE_8K) ? GROUP_W'((FFT_N_MAX - (CARRIERS_8K - 1) / 2) / 4) :
          GROUP_W'(((1 << FFT_LOG2_2K) - (CARRIERS_2K - 1) / 2) / 4);
    end else if (state_r == DD_RUN) begin
      if (take) begin
        taken_nxt = taken_r + 1'b1;
      end
      if (push) begin
        pushed_nxt = pushed_r + 1'b1;
      end
      if (write) begin
        written_nxt = written_r + 1'b1;
        group_nxt   = (group_r + 1'b1) & group_mask;
        if (written_r == group_count - 1'b1) begin
          state_nxt = DD_IDLE;
          done_nxt  = 1'b1;
        end
      end
    end
  end

  assign pending_nxt = pending_r + (QUEUE_W + 1)'(take_push) - (QUEUE_W + 1)'(carrier_push);

  // Stage 0
  always_ff @(posedge i_clk) begin
    in_kind_r     <= i_car_kind;
    in_decision_r <= i_car_decision;
    in_rel_ok_r   <= (i_car_rel >= rel_min_r);
    in_y_r        <= i_car_y;
    in_h_r        <= i_car_h;
    in_lane_r     <= taken_r[1:0];
    in_bit_r      <= taken_r[4:0];
    in_push_r     <= take_push;
  end

  // Stage 1, the sign word of the carrier arrives with it
  assign decision_re = in_decision_r.i;
  assign decision_im = in_decision_r.q;
  assign magnitude_re = level_magnitude(
      constellation_r, decision_re[OUT_W-1] ? OUT_W'(-decision_re) : OUT_W'(decision_re)
  );
  assign magnitude_im = level_magnitude(
      constellation_r, decision_im[OUT_W-1] ? OUT_W'(-decision_im) : OUT_W'(decision_im)
  );
  assign index_re = decision_re[OUT_W-1] ? -INDEX_W'(magnitude_re) : INDEX_W'(magnitude_re);
  assign index_im = decision_im[OUT_W-1] ? -INDEX_W'(magnitude_im) : INDEX_W'(magnitude_im);

  always_comb begin
    case (in_kind_r)
      CARRIER_SP, CARRIER_CP: select = SELECT_PILOT;
      CARRIER_DATA:           select = in_rel_ok_r ? SELECT_LS : SELECT_H1;
      default:                select = SELECT_H1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    index_re_r   <= index_re;
    index_im_r   <= index_im;
    recip_r      <= recip_entry(constellation_r, magnitude_re, magnitude_im);
    negate_r     <= i_sign_word[in_bit_r];
    select_r     <= select;
    index_y_r    <= in_y_r;
    index_h_r    <= in_h_r;
    index_lane_r <= in_lane_r;
    index_push_r <= in_push_r;
  end

  // Stages 2 to 5
  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_calc
    vb_dd_calc u_calc (
        .i_clk     (i_clk),
        .i_index_re(index_re_r),
        .i_index_im(index_im_r),
        .i_recip   (recip_r),
        .i_negate  (negate_r),
        .i_select  (select_r),
        .i_y       (index_y_r[branch]),
        .i_h       (index_h_r[branch]),
        .o_value   (value[branch])
    );
  end

  always_ff @(posedge i_clk) begin
    delay_push_r <= {delay_push_r[DELAY-2:0], index_push_r};
    delay_lane_r <= {delay_lane_r[DELAY-2:0], index_lane_r};
  end

  assign value_valid = delay_valid_r[DELAY-1];
  assign value_push = delay_push_r[DELAY-1];
  assign value_lane = delay_lane_r[DELAY-1];
  assign pipe_busy = in_valid_r || index_valid_r || (|delay_valid_r);

  // Group assembly
  assign carrier_push = value_valid && value_push;
  assign guard_push = (state_r == DD_RUN) && (taken_r == carrier_count) && !pipe_busy &&
      (pushed_r < group_count) && (queue_count_r < (QUEUE_W + 1)'(QUEUE_DEPTH));
  assign push = carrier_push || guard_push;

  always_comb begin
    push_data = '0;
    if (carrier_push) begin
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        for (int lane = 0; lane < 3; lane++) begin
          push_data[branch][lane] = lanes_r[branch][lane];
        end
        push_data[branch][value_lane] = value[branch];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start || carrier_push) begin
      lanes_r <= '0;
    end else if (value_valid) begin
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        lanes_r[branch][value_lane] <= value[branch];
      end
    end
  end

  // Write queue, drained whenever vb_eq leaves the port free. Whether a write
  // is due is kept in can_write_r, so the valid is one gate after
  // i_port_busy. The write is not gated with the reset. The control registers
  // it reaches here, in vb_seq and in vb_fft are reset at the same edge, so a
  // write in the first reset cycle reaches no bank.
  assign write = can_write_r && !(|i_port_busy);
  assign queue_count_nxt = queue_count_r + (QUEUE_W + 1)'(push) - (QUEUE_W + 1)'(write);
  assign can_write_nxt = !start && (state_nxt == DD_RUN) && (queue_count_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[queue_wr_r] <= push_data;
    end
  end

  // Queue head register, so that the request data leave a register. A push
  // into the entry that becomes the head bypasses the queue.
  always_comb begin
    if (start) begin
      queue_rd_nxt = '0;
    end else begin
      queue_rd_nxt = queue_rd_r + QUEUE_W'(write);
    end
    head_nxt = queue_r[queue_rd_nxt];
    if (push && !start && (queue_wr_r == queue_rd_nxt)) begin
      head_nxt = push_data;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      o_tm_req[branch]       = '0;
      o_tm_req[branch].valid = write;
      o_tm_req[branch].write = 1'b1;
      o_tm_req[branch].set   = wr_set_r[branch];
      o_tm_req[branch].group = group_r;
      o_tm_req[branch].wdata = head_r[branch];
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= DD_IDLE;
      mode_r          <= MODE_2K;
      constellation_r <= CONST_QPSK;
      rel_min_r       <= '0;
      wr_set_r        <= '0;
      taken_r         <= '0;
      pushed_r        <= '0;
      written_r       <= '0;
      group_r         <= '0;
      pending_r       <= '0;
      done_r          <= 1'b0;
      in_valid_r      <= 1'b0;
      index_valid_r   <= 1'b0;
      delay_valid_r   <= '0;
      queue_wr_r      <= '0;
      queue_rd_r      <= '0;
      queue_count_r   <= '0;
      can_write_r     <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      can_write_r   <= can_write_nxt;
      taken_r       <= taken_nxt;
      pushed_r      <= pushed_nxt;
      written_r     <= written_nxt;
      group_r       <= group_nxt;
      pending_r     <= start ? '0 : pending_nxt;
      done_r        <= done_nxt;
      in_valid_r    <= take;
      index_valid_r <= in_valid_r;
      delay_valid_r <= {delay_valid_r[DELAY-2:0], index_valid_r};
      if (start) begin
        mode_r          <= i_mode;
        constellation_r <= i_constellation;
        rel_min_r       <= i_rel_min;
        wr_set_r        <= i_wr_set;
        queue_wr_r      <= '0;
        queue_rd_r      <= '0;
        queue_count_r   <= '0;
      end else begin
        if (push) begin
          queue_wr_r <= queue_wr_r + 1'b1;
        end
        queue_rd_r <= queue_rd_nxt;
        queue_count_r <= queue_count_nxt;
      end
    end
  end

  assign o_busy = (state_r != DD_IDLE) || done_r;
  assign o_done = {NUM_BRANCHES{done_r}};

  // Checks
`ifndef SYNTHESIS
  logic [WRITES_W-1:0] check_writes_r;
  logic [GROUP_W-1:0] check_group;
  logic [FFT_LOG2_MAX-1:0] guard_low;
  logic [FFT_LOG2_MAX-1:0] guard_high;
  logic guard_nonzero;
  logic decision_on_level;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      check_writes_r <= '0;
    end else if (o_tm_req[0].valid) begin
      check_writes_r <= check_writes_r + 1'b1;
    end
  end

  assign check_group = GROUP_W'(first_group + GROUP_W'(check_writes_r)) & group_mask;

  // Guard bins lie between bin (K - 1) / 2 and bin N - (K - 1) / 2, exclusive
  assign guard_low = (mode_r == MODE_8K) ? FFT_LOG2_MAX'((CARRIERS_8K - 1) / 2 + 1) :
      FFT_LOG2_MAX'((CARRIERS_2K - 1) / 2 + 1);
  assign guard_high = (mode_r == MODE_8K) ? FFT_LOG2_MAX'(FFT_N_MAX - (CARRIERS_8K - 1) / 2 - 1) :
      FFT_LOG2_MAX'((1 << FFT_LOG2_2K) - (CARRIERS_2K - 1) / 2 - 1);

  always_comb begin
    logic [FFT_LOG2_MAX-1:0] bin;
    guard_nonzero = 1'b0;
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      for (int lane = 0; lane < 4; lane++) begin
        bin = {o_tm_req[branch].group, 2'(lane)};
        if ((bin >= guard_low) && (bin <= guard_high) && (o_tm_req[branch].wdata[lane] != '0)) begin
          guard_nonzero = 1'b1;
        end
      end
    end
  end

  function automatic logic on_level(input constellation_e constellation,
                                    input logic signed [OUT_W-1:0] component);
    logic [OUT_W-1:0] magnitude;
    magnitude = component[OUT_W-1] ? OUT_W'(-component) : OUT_W'(component);
    if (constellation == CONST_QPSK) begin
      return magnitude == OUT_W'(LEVEL_QPSK);
    end else if (constellation == CONST_16QAM) begin
      return (magnitude == OUT_W'(LEVEL_16QAM)) || (magnitude == OUT_W'(3 * LEVEL_16QAM));
    end
    return (magnitude == OUT_W'(LEVEL_64QAM)) || (magnitude == OUT_W'(3 * LEVEL_64QAM)) ||
        (magnitude == OUT_W'(5 * LEVEL_64QAM)) || (magnitude == OUT_W'(7 * LEVEL_64QAM));
  endfunction

  assign decision_on_level = on_level(
      constellation_r, i_car_decision.i
  ) && on_level(
      constellation_r, i_car_decision.q
  );

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start[0] |-> (state_r == DD_IDLE) && !done_r)
  else $error("vb_dd: start while busy");

  ap_start_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start == '0) || (&i_start))
  else $error("vb_dd: branch starts out of step");

  ap_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tm_req[0].valid |-> (o_tm_req[0].group == check_group))
  else $error("vb_dd: group %0d written, %0d expected", o_tm_req[0].group, check_group);

  ap_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done[0] |-> (check_writes_r == group_count))
  else $error("vb_dd: job ended after %0d of %0d writes", check_writes_r, group_count);

  ap_write_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tm_req[0].valid |-> (check_writes_r < group_count))
  else $error("vb_dd: write past the last group");

  ap_guard_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tm_req[0].valid |-> !guard_nonzero)
  else $error("vb_dd: non-zero guard bin in group %0d", o_tm_req[0].group);

  ap_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tm_req[0].valid |-> !(|i_port_busy))
  else $error("vb_dd: request while vb_eq owns the port");

  ap_request_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tm_req[0].valid |-> (state_r == DD_RUN))
  else $error("vb_dd: request outside a job");

  ap_can_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    can_write_r == ((state_r == DD_RUN) && (queue_count_r != '0)))
  else $error("vb_dd: write register differs from the queue state");

  ap_head_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (queue_count_r != '0) |-> (head_r == queue_r[queue_rd_r]))
  else $error("vb_dd: queue head register differs from entry %0d", queue_rd_r);

  ap_branches_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tm_req[0].valid == o_tm_req[NUM_BRANCHES-1].valid)
  else $error("vb_dd: branch writes out of step");

  ap_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done[0] |=> !o_done[0] && (state_r == DD_IDLE))
  else $error("vb_dd: done twice");

  ap_carrier_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_car_carrier == CARRIER_W'(taken_r)))
  else $error("vb_dd: carrier %0d taken, %0d expected", i_car_carrier, taken_r);

  ap_carrier_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_car_last == (taken_r == carrier_count - 1'b1)))
  else $error("vb_dd: last flag on carrier %0d", taken_r);

  ap_decision_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && (i_car_kind == CARRIER_DATA) |-> decision_on_level)
  else
    $error(
        "vb_dd: decision (%0d, %0d) is not a constellation point",
        i_car_decision.i,
        i_car_decision.q
    );

  ap_queue_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(queue_count_r) + 32'(pending_r) <= QUEUE_DEPTH)
  else $error("vb_dd: write queue credit exceeded");
`endif

endmodule

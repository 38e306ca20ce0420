// Extraction datapath of the pilot unit
//
// Each normalized carrier is derotated by the common phase error and the
// timing ramp, whose angle arrives per carrier from the ramp walker, and at pilot
// positions on the third-carrier grid its LS value is formed. A job sends
// either the pilots or every carrier, as i_send_data selects. Carriers wait in
// a small FIFO until their stream has taken them, and the caller only issues a
// carrier when a FIFO place is reserved for it, so nothing above the FIFO ever
// stalls.
module vb_pilot_ext
  import vb_pkg::*;
  import vb_pilot_pkg::*;
  import vb_sine_pkg::TRIG_W;
#(
    parameter int FIFO_DEPTH = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_active,
    input  logic                           i_send_data,
    input  logic signed  [     TRIG_W-1:0] i_cos_4,
    input  logic signed  [     TRIG_W-1:0] i_sin_4,
    input  logic                           i_valid_6,
    input  carrier_tag_t                   i_tag_6,
    input  cplx18_t                        i_value_6,
    input  logic                           i_sat_6,
    output logic                           o_pop,
    output logic                           o_last_done,
    output logic                           o_pilot_valid,
    input  logic                           i_pilot_ready,
    output grid_pilot_t                    o_pilot,
    output logic                           o_data_valid,
    input  logic                           i_data_ready,
    output cplx18_t                        o_data,
    output logic         [SAT_COUNT_W-1:0] o_sat_count
);

  localparam int TRIPLE_W = MANT_W + 2;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic                            valid_7_r;
  logic                            valid_8_r;
  logic                            push_valid_r;
  // The tag is delayed whole and synthesis drops the fields read only by measurement
  /* verilator lint_off UNUSEDSIGNAL */
  carrier_tag_t                    tag_7_r;
  carrier_tag_t                    tag_8_r;
  carrier_tag_t                    push_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            sat_7_r;
  logic                            sat_8_r;
  logic                            push_sat_r;
  cplx18_t                         derotated;
  logic                            derotate_sat;
  logic signed  [    TRIPLE_W-1:0] triple_re;
  logic signed  [    TRIPLE_W-1:0] triple_im;
  logic signed  [    TRIPLE_W-1:0] signed_re;
  logic signed  [    TRIPLE_W-1:0] signed_im;
  cplx18_t                         ls;
  ext_record_t                     record;
  ext_record_t                     head;
  logic                            push;
  logic                            empty;
  logic         [FIFO_COUNT_W-1:0] fifo_count;
  logic                            data_sent_r;
  logic                            pilot_sent_r;
  logic                            data_done;
  logic                            pilot_done;
  logic                            pop;
  logic         [ SAT_COUNT_W-1:0] sat_count_r;
  logic signed  [      TRIG_W-1:0] cos_5_r;
  logic signed  [      TRIG_W-1:0] sin_5_r;
  logic signed  [      TRIG_W-1:0] cos_6_r;
  logic signed  [      TRIG_W-1:0] sin_6_r;

  // Derotation angle of each carrier, two stages behind its value
  always_ff @(posedge i_clk) begin
    cos_5_r <= i_cos_4;
    sin_5_r <= i_sin_4;
    cos_6_r <= cos_5_r;
    sin_6_r <= sin_5_r;
  end

  // Rotation by the negated common phase error and timing ramp
  vb_pilot_rot u_derotate (
      .i_clk  (i_clk),
      .i_value(i_value_6),
      .i_cos  (cos_6_r),
      .i_sin  (sin_6_r),
      .o_value(derotated),
      .o_sat  (derotate_sat)
  );

  always_ff @(posedge i_clk) begin
    tag_7_r    <= i_tag_6;
    tag_8_r    <= tag_7_r;
    push_tag_r <= tag_8_r;
    sat_7_r    <= i_sat_6;
    sat_8_r    <= sat_7_r;
    push_sat_r <= sat_8_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_7_r    <= 1'b0;
      valid_8_r    <= 1'b0;
      push_valid_r <= 1'b0;
    end else begin
      valid_7_r    <= i_active && i_valid_6;
      valid_8_r    <= valid_7_r;
      push_valid_r <= valid_8_r;
    end
  end

  // LS value, 3/4 of the value times the reference sign. It cannot overflow
  // 18 bits because the input is already saturated symmetrically.
  assign triple_re = TRIPLE_W'(derotated.re) + (TRIPLE_W'(derotated.re) <<< 1);
  assign triple_im = TRIPLE_W'(derotated.im) + (TRIPLE_W'(derotated.im) <<< 1);
  assign signed_re = (push_tag_r.sign ? -triple_re : triple_re) + TRIPLE_W'(2);
  assign signed_im = (push_tag_r.sign ? -triple_im : triple_im) + TRIPLE_W'(2);
  assign ls.re = MANT_W'(signed_re >>> 2);
  assign ls.im = MANT_W'(signed_im >>> 2);

  // Record for the output streams
  always_comb begin
    record.data = derotated;
    record.ls = ls;
    record.grid = push_tag_r.grid;
    record.scattered = push_tag_r.scattered;
    record.continual = push_tag_r.continual;
    record.pilot     = !i_send_data && push_tag_r.on_grid && (push_tag_r.scattered || push_tag_r.continual);
    record.send_data = i_send_data;
    record.last = push_tag_r.last;
  end

  assign push = push_valid_r;

  vb_fifo #(
      .WIDTH($bits(ext_record_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (record),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(fifo_count)
  );

  // The head leaves once every stream it goes to has taken it
  assign o_data_valid  = !empty && head.send_data && !data_sent_r;
  assign o_pilot_valid = !empty && head.pilot && !pilot_sent_r;
  assign data_done     = !head.send_data || data_sent_r || i_data_ready;
  assign pilot_done    = !head.pilot || pilot_sent_r || i_pilot_ready;
  assign pop           = !empty && data_done && pilot_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_sent_r  <= 1'b0;
      pilot_sent_r <= 1'b0;
    end else if (pop) begin
      data_sent_r  <= 1'b0;
      pilot_sent_r <= 1'b0;
    end else begin
      if (o_data_valid && i_data_ready) begin
        data_sent_r <= 1'b1;
      end
      if (o_pilot_valid && i_pilot_ready) begin
        pilot_sent_r <= 1'b1;
      end
    end
  end

  // Saturated carriers of the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else if (i_clear) begin
      sat_count_r <= '0;
    end else if (push && (push_sat_r || derotate_sat) && (sat_count_r != '1)) begin
      sat_count_r <= sat_count_r + 1'b1;
    end
  end

  assign o_data            = head.data;
  assign o_pilot.grid      = head.grid;
  assign o_pilot.scattered = head.scattered;
  assign o_pilot.continual = head.continual;
  assign o_pilot.value     = head.ls;
  assign o_pop             = pop;
  assign o_last_done       = pop && head.last;
  assign o_sat_count       = sat_count_r;

`ifndef SYNTHESIS
  default clocking checks_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Checks
  ap_data_stable :
  assert property (o_data_valid && !i_data_ready |=> o_data_valid && $stable(o_data))
  else $error("vb_pilot_ext: data payload changed while stalled");

  ap_pilot_stable :
  assert property (o_pilot_valid && !i_pilot_ready |=> o_pilot_valid && $stable(o_pilot))
  else $error("vb_pilot_ext: pilot payload changed while stalled");

  ap_continual_on_grid :
  assert property (push_valid_r && push_tag_r.continual |-> push_tag_r.on_grid)
  else $error("vb_pilot_ext: continual pilot %0d off the third-carrier grid", push_tag_r.carrier);

  ap_fifo_room :
  assert property (push |-> int'(fifo_count) < FIFO_DEPTH || pop)
  else $error("vb_pilot_ext: carrier issued without a reserved FIFO place");
`endif

endmodule

// TPS bit register, frame sync, symbol index in frame and frame counter
//
// Every update carries one symbol's differential TPS metric and the number of
// symbols since the previous update. The last 16 bits are kept in a shift
// register with a valid mask, and frame sync is found where they match the
// sync word or its inverse, which makes that symbol index 16. While in sync,
// each bit is written at its index, the frame is latched after index 67, and
// a mismatch of a complete sync field at index 16 drops the sync.
module vb_loops_tps
  import vb_pkg::*;
  import vb_loops_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_restart,
    input  logic                             i_update,
    input  logic signed [        METRIC_W:0] i_metric,
    input  logic                             i_gap,
    input  logic        [               6:0] i_advance,
    input  logic                             i_lose_sync,
    input  logic        [              15:0] i_sync_word,
    output logic                             o_frame_sync,
    output logic        [SYM_IN_FRAME_W-1:0] o_sym_in_frame,
    output logic        [   FRAME_CNT_W-1:0] o_frame_cnt,
    output logic                             o_frame_valid,
    output logic        [      TPS_BITS-1:0] o_bits,
    output logic        [      TPS_BITS-1:0] o_mask
);

  localparam int SYNC_W = 16;
  localparam int SYNC_INDEX = 16;
  localparam int LAST_INDEX = TPS_BITS - 1;
  localparam logic [6:0] FRAME_LEN = 7'(TPS_BITS);
  localparam logic [6:0] SYNC_LEN = 7'(SYNC_W);
  localparam logic [SYM_IN_FRAME_W-1:0] SYNC_POS = SYM_IN_FRAME_W'(SYNC_INDEX);
  localparam logic [SYM_IN_FRAME_W-1:0] LAST_POS = SYM_IN_FRAME_W'(LAST_INDEX);

  logic sync_r, sync_nxt;
  logic [SYM_IN_FRAME_W-1:0] index_r, index_nxt;
  logic [FRAME_CNT_W-1:0] frame_cnt_r, frame_cnt_nxt;
  logic [SYNC_W-1:0] recent_bits_r, recent_bits_nxt;
  logic [SYNC_W-1:0] recent_valid_r, recent_valid_nxt;
  logic [TPS_BITS-1:0] bits_r, bits_nxt;
  logic [TPS_BITS-1:0] mask_r, mask_nxt;
  logic latched_r, latched_nxt;
  logic frame_valid_r, frame_valid_nxt;
  logic [TPS_BITS-1:0] out_bits_r, out_bits_nxt;
  logic [TPS_BITS-1:0] out_mask_r, out_mask_nxt;

  logic bit_value;
  logic bit_valid;
  logic [7:0] index_sum;
  logic crossing;
  logic [SYM_IN_FRAME_W-1:0] index_new;
  logic [SYNC_W-1:0] shifted_bits;
  logic [SYNC_W-1:0] shifted_valid;
  logic field_complete;
  logic match_plain;
  logic match_inverse;

  assign bit_value = i_metric < 0;
  assign bit_valid = !i_gap;
  assign index_sum = {1'b0, index_r} + {1'b0, i_advance};
  assign crossing = index_sum >= {1'b0, FRAME_LEN};
  assign index_new = crossing ? SYM_IN_FRAME_W'(index_sum - {1'b0, FRAME_LEN}) :
      SYM_IN_FRAME_W'(index_sum);

  // Missing symbols enter the shift register as invalid bits
  always_comb begin
    if (i_advance >= SYNC_LEN) begin
      shifted_bits  = {{(SYNC_W - 1) {1'b0}}, bit_value};
      shifted_valid = {{(SYNC_W - 1) {1'b0}}, bit_valid};
    end else begin
      shifted_bits  = (recent_bits_r << i_advance) | SYNC_W'(bit_value);
      shifted_valid = (recent_valid_r << i_advance) | SYNC_W'(bit_valid);
    end
  end

  assign field_complete = &shifted_valid;
  assign match_plain = shifted_bits == i_sync_word;
  assign match_inverse = shifted_bits == ~i_sync_word;

  always_comb begin
    sync_nxt = sync_r;
    index_nxt = index_r;
    frame_cnt_nxt = frame_cnt_r;
    recent_bits_nxt = recent_bits_r;
    recent_valid_nxt = recent_valid_r;
    bits_nxt = bits_r;
    mask_nxt = mask_r;
    latched_nxt = latched_r;
    frame_valid_nxt = 1'b0;
    out_bits_nxt = out_bits_r;
    out_mask_nxt = out_mask_r;

    if (i_restart) begin
      sync_nxt = 1'b0;
      recent_valid_nxt = '0;
      mask_nxt = '0;
    end else if (i_update) begin
      recent_bits_nxt  = shifted_bits;
      recent_valid_nxt = shifted_valid;

      if (sync_r && !i_lose_sync && (i_advance < FRAME_LEN)) begin
        // A frame left without its last symbol is latched on the way out
        if (crossing) begin
          frame_cnt_nxt = frame_cnt_r + 1'b1;
          if (!latched_r) begin
            frame_valid_nxt = 1'b1;
            out_bits_nxt = bits_r;
            out_mask_nxt = mask_r;
          end
          bits_nxt = '0;
          mask_nxt = '0;
          latched_nxt = 1'b0;
        end
        index_nxt = index_new;
        bits_nxt[index_new] = bit_value;
        mask_nxt[index_new] = bit_valid;

        if (index_new == LAST_POS) begin
          frame_valid_nxt = 1'b1;
          out_bits_nxt = bits_nxt;
          out_mask_nxt = mask_nxt;
          latched_nxt = 1'b1;
        end

        if ((index_new == SYNC_POS) && field_complete && !match_plain && !match_inverse) begin
          sync_nxt = 1'b0;
          mask_nxt = '0;
        end
      end else if (!i_lose_sync && field_complete && (match_plain || match_inverse)) begin
        // The plain word marks an even frame, the inverted word an odd one
        sync_nxt = 1'b1;
        index_nxt = SYNC_POS;
        frame_cnt_nxt = match_inverse ? FRAME_CNT_W'(1) : '0;
        bits_nxt = '0;
        mask_nxt = '0;
        for (int i = 0; i < SYNC_W; i++) begin
          bits_nxt[SYNC_INDEX-i] = shifted_bits[i];
          mask_nxt[SYNC_INDEX-i] = 1'b1;
        end
        latched_nxt = 1'b0;
      end else begin
        sync_nxt = 1'b0;
        mask_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= 1'b0;
      index_r <= '0;
      frame_cnt_r <= '0;
      recent_bits_r <= '0;
      recent_valid_r <= '0;
      bits_r <= '0;
      mask_r <= '0;
      latched_r <= 1'b0;
      frame_valid_r <= 1'b0;
      out_bits_r <= '0;
      out_mask_r <= '0;
    end else begin
      sync_r <= sync_nxt;
      index_r <= index_nxt;
      frame_cnt_r <= frame_cnt_nxt;
      recent_bits_r <= recent_bits_nxt;
      recent_valid_r <= recent_valid_nxt;
      bits_r <= bits_nxt;
      mask_r <= mask_nxt;
      latched_r <= latched_nxt;
      frame_valid_r <= frame_valid_nxt;
      out_bits_r <= out_bits_nxt;
      out_mask_r <= out_mask_nxt;
    end
  end

  // Frame fields read zero without sync
  assign o_frame_sync = sync_r;
  assign o_sym_in_frame = sync_r ? index_r : '0;
  assign o_frame_cnt = sync_r ? frame_cnt_r : '0;
  assign o_frame_valid = frame_valid_r;
  assign o_bits = out_bits_r;
  assign o_mask = out_mask_r;

  // Checks
`ifndef SYNTHESIS
  ap_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r <= LAST_POS)
  else $error("vb_loops_tps: symbol index %0d out of frame", index_r);

  ap_latch_in_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_valid_r |-> $past(sync_r))
  else $error("vb_loops_tps: frame latched without sync");

  ap_restart_unsynced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_restart |=> !sync_r && (recent_valid_r == '0) && (mask_r == '0))
  else $error("vb_loops_tps: sync, valid flags or frame mask left by a restart");
`endif

endmodule

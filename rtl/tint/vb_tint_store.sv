// Pilot store writer with linear time interpolation
//
// Every pilot of the symbol being stored is written into its own slot. A
// scattered pilot is also compared with the latest scattered pilot of its grid
// position, rotated into the new symbol's window timing, and every stored
// symbol for which it is the next pilot at that position, found in store order,
// gets its pseudo-pilot at quarter steps. Where the older pilot belongs to
// another epoch, each of those symbols instead holds the pilot of its own epoch,
// and the latest pilot is replaced in every case.
module vb_tint_store
  import vb_pkg::*;
  import vb_tint_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_start_store,
    /* verilator lint_off UNUSEDSIGNAL */
    // Guard and frame fields of the descriptor play no part in the store
    input  sym_desc_t                                      i_store_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           i_stop_store,
    input  logic                                           i_pilot_valid,
    output logic                                           o_pilot_ready,
    input  grid_pilot_t                                    i_pilot,
    output slot_desc_t  [SLOT_COUNT-1:0]                   o_desc,
    output logic        [    SLOT_W-1:0]                   o_next_slot,
    output logic                                           o_idle,
    output logic                                           o_init_busy,
    // Latest-pilot RAM
    output logic                                           o_latest_en,
    output logic                                           o_latest_we,
    output logic        [    GRID_W-1:0]                   o_latest_addr,
    output logic        [  LATEST_W-1:0]                   o_latest_wdata,
    input  logic        [  LATEST_W-1:0]                   i_latest_rdata,
    // Slot RAM writes, one grid position for all slots
    output logic        [SLOT_COUNT-1:0]                   o_slot_we,
    output logic        [    GRID_W-1:0]                   o_slot_addr,
    output logic        [SLOT_COUNT-1:0][SLOT_ENTRY_W-1:0] o_slot_wdata
);

  localparam int SUM_W = MANT_W + 3;

  // Sideband carried around the rotator
  typedef struct packed {
    logic [GRID_W-1:0]           grid;
    logic                        scattered;
    logic                        continual;
    cplx18_t                     value;
    fill_kind_e [SLOT_COUNT-1:0] kind;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  // Slot descriptors and the slots that this symbol writes
  slot_desc_t [SLOT_COUNT-1:0] desc_r;
  logic [SLOT_W-1:0] wr_slot_r;
  logic [SLOT_W-1:0] own_slot_r;
  logic [TAG_W-1:0] own_tag_r;
  logic [EPOCH_W-1:0] own_epoch_r;
  logic [FFT_LOG2_MAX-1:0] own_win_r;
  fft_mode_e own_mode_r;
  logic armed_r;
  logic [SLOT_COUNT-1:0] write_nxt;
  logic [SLOT_COUNT-1:0] near_nxt;
  logic [SLOT_COUNT-1:0][1:0] weight_nxt;
  logic [SLOT_COUNT-1:0] write_r;
  logic [SLOT_COUNT-1:0] near_r;
  logic [SLOT_COUNT-1:0][1:0] weight_r;

  // Back from the new symbol in store order, up to an empty slot or one with its pilot phase
  always_comb begin
    logic walking;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] distance;
    write_nxt = '0;
    near_nxt = '0;
    weight_nxt = '0;
    walking = 1'b1;
    for (int k = 1; k < SLOT_COUNT; k++) begin
      slot = wr_slot_r - SLOT_W'(k);
      walking = walking && desc_r[slot].present
          && (desc_r[slot].pilot_phase != i_store_desc.pilot_phase);
      write_nxt[slot] = walking;
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      distance = i_store_desc.tag - desc_r[s].tag;
      near_nxt[s] = (distance >= TAG_W'(1)) && (distance <= TAG_W'(3));
      weight_nxt[s] = distance[1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        desc_r[s] <= '0;
      end
      wr_slot_r <= '0;
      own_slot_r <= '0;
      armed_r <= 1'b0;
      write_r <= '0;
    end else begin
      if (i_start_store) begin
        desc_r[wr_slot_r] <= '{
            present: 1'b1,
            tag: i_store_desc.tag,
            epoch: i_store_desc.epoch,
            pilot_phase: i_store_desc.pilot_phase,
            win_offset: i_store_desc.win_offset
        };
        own_slot_r <= wr_slot_r;
        wr_slot_r <= wr_slot_r + 1'b1;
        armed_r <= 1'b1;
        write_r <= write_nxt;
      end else if (i_stop_store) begin
        armed_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_tag_r <= '0;
      own_epoch_r <= '0;
      own_win_r <= '0;
      own_mode_r <= MODE_8K;
      near_r <= '0;
      weight_r <= '0;
    end else if (i_start_store) begin
      own_tag_r <= i_store_desc.tag;
      own_epoch_r <= i_store_desc.epoch;
      own_win_r <= i_store_desc.win_offset;
      own_mode_r <= i_store_desc.mode;
      near_r <= near_nxt;
      weight_r <= weight_nxt;
    end
  end

  assign o_desc = desc_r;
  assign o_next_slot = wr_slot_r;

  // Latest-pilot clear after reset
  logic init_r;
  logic [GRID_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_r <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == GRID_W'(GRID_8K - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  assign o_init_busy = init_r;

  // Stage 0: accept, read the latest pilot. A scattered pilot blocks the next
  // cycle because its latest-pilot write takes the single RAM port then.
  logic block_r;
  logic accept;
  logic s1_valid_r;
  grid_pilot_t s1_pilot_r;
  logic [FFT_LOG2_MAX-1:0] s1_bin_r;
  logic [FFT_LOG2_MAX-1:0] bin_sum;
  logic [FFT_LOG2_MAX-1:0] centre;

  // The ready is not gated with the reset. From the second reset cycle on
  // init_r holds it low, and a pilot taken in the first one only starts a
  // latest-pilot read into stage 1, which is reset at the same edge.
  assign o_pilot_ready = !init_r && !block_r;
  assign accept = i_pilot_valid && o_pilot_ready && armed_r;
  assign centre = (own_mode_r == MODE_8K) ? FFT_LOG2_MAX'(CENTRE_8K) : FFT_LOG2_MAX'(CENTRE_2K);
  assign bin_sum = FFT_LOG2_MAX'({i_pilot.grid, 1'b0}) + FFT_LOG2_MAX'(i_pilot.grid) - centre;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r <= 1'b0;
      s1_valid_r <= 1'b0;
    end else begin
      block_r <= accept && i_pilot.scattered;
      s1_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_pilot_r <= i_pilot;
    s1_bin_r   <= bin_sum;
  end

  // Stage 1: partner check, latest-pilot update
  latest_sp_t latest;
  logic partner;
  logic [FFT_LOG2_MAX-1:0] delay_nxt;
  fill_kind_e [SLOT_COUNT-1:0] kind_nxt;
  logic s2_valid_r;
  side_t s2_side_r;
  cplx18_t s2_older_r;
  logic [FFT_LOG2_MAX-1:0] s2_bin_r;
  logic [FFT_LOG2_MAX-1:0] s2_delay_r;

  assign latest = latest_sp_t'(i_latest_rdata);
  assign partner = latest.valid && (latest.epoch == own_epoch_r) && (latest.tag == own_tag_r - TAG_W'(4));
  assign delay_nxt = own_win_r - latest.win_offset;

  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (near_r[s] && partner) begin
        kind_nxt[s] = FILL_INTERP;
      end else if (near_r[s] && desc_r[s].epoch == own_epoch_r) begin
        kind_nxt[s] = FILL_LATER;
      end else if (latest.valid && desc_r[s].epoch == latest.epoch) begin
        kind_nxt[s] = FILL_EARLIER;
      end else begin
        kind_nxt[s] = FILL_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_side_r <= '{
        grid: s1_pilot_r.grid,
        scattered: s1_pilot_r.scattered,
        continual: s1_pilot_r.continual,
        value: s1_pilot_r.value,
        kind: kind_nxt
    };
    s2_older_r <= latest.value;
    s2_bin_r <= s1_bin_r;
    s2_delay_r <= delay_nxt;
  end

  // Latest-pilot port: clear, read at stage 0, write at stage 1
  always_comb begin
    o_latest_en = 1'b0;
    o_latest_we = 1'b0;
    o_latest_addr = i_pilot.grid;
    o_latest_wdata = '0;
    if (init_r) begin
      o_latest_en   = 1'b1;
      o_latest_we   = 1'b1;
      o_latest_addr = init_addr_r;
    end else if (s1_valid_r && s1_pilot_r.scattered) begin
      o_latest_en = 1'b1;
      o_latest_we = 1'b1;
      o_latest_addr = s1_pilot_r.grid;
      o_latest_wdata = LATEST_W'(latest_sp_t
'{
          valid: 1'b1,
          tag: own_tag_r,
          epoch: own_epoch_r,
          win_offset: own_win_r,
          value: s1_pilot_r.value
      }
      );
    end else if (accept && i_pilot.scattered) begin
      o_latest_en = 1'b1;
    end
  end

  // Stage 2: rotation angle of the older pilot
  logic [FFT_LOG2_MAX-1:0] product;
  logic s3_valid_r;
  side_t s3_side_r;
  cplx18_t s3_older_r;
  logic [FFT_LOG2_MAX-1:0] s3_phase_r;

  assign product = s2_bin_r * s2_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_side_r  <= s2_side_r;
    s3_older_r <= s2_older_r;
    s3_phase_r <= rotation_index(own_mode_r, product);
  end

  // Stages 3 to 7: rotator
  logic rot_valid;
  cplx18_t rot_value;
  logic [SIDE_W-1:0] rot_side_bits;
  side_t rot_side;

  vb_rotate #(
      .SIDE_W(SIDE_W)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s3_valid_r),
      .i_phase(s3_phase_r),
      .i_value(s3_older_r),
      .i_side (SIDE_W'(s3_side_r)),
      .o_valid(rot_valid),
      .o_value(rot_value),
      .o_side (rot_side_bits)
  );

  assign rot_side = side_t'(rot_side_bits);

  // Stage 8: quarter-step interpolation, (j*older + (4-j)*newer + 2) >>> 2
  function automatic logic signed [MANT_W-1:0] blend(
      input logic signed [MANT_W-1:0] older, input logic signed [MANT_W-1:0] newer, input int j);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(older) * SUM_W'(j) + SUM_W'(newer) * SUM_W'(4 - j) + SUM_W'(2);
    return MANT_W'(sum >>> 2);
  endfunction

  logic s8_valid_r;
  logic [SLOT_COUNT-1:0] s8_we_r;
  logic [GRID_W-1:0] s8_grid_r;
  logic [SLOT_COUNT-1:0][SLOT_ENTRY_W-1:0] s8_wdata_r;
  cplx18_t [3:0] blended;
  slot_entry_t [SLOT_COUNT-1:0] entry;

  always_comb begin
    for (int j = 0; j <= 3; j++) begin
      blended[j].re = blend(rot_value.re, rot_side.value.re, j);
      blended[j].im = blend(rot_value.im, rot_side.value.im, j);
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (SLOT_W'(s) == own_slot_r) begin
        entry[s].valid = 1'b1;
        entry[s].value = rot_side.value;
      end else begin
        unique case (rot_side.kind[s])
          FILL_INTERP: begin
            entry[s].valid = 1'b1;
            entry[s].value = blended[weight_r[s]];
          end
          FILL_LATER: begin
            entry[s].valid = 1'b1;
            entry[s].value = rot_side.value;
          end
          FILL_EARLIER: begin
            entry[s].valid = 1'b1;
            entry[s].value = rot_value;
          end
          FILL_NONE: begin
            entry[s].valid = 1'b0;
            entry[s].value = '0;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s8_valid_r <= 1'b0;
      s8_we_r <= '0;
    end else begin
      s8_valid_r <= rot_valid;
      s8_we_r <= '0;
      if (rot_valid) begin
        // Continual pilots are own pilots of every symbol, so no other slot
        // is written for them.
        if (rot_side.scattered && !rot_side.continual) begin
          s8_we_r <= write_r;
        end
        s8_we_r[own_slot_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s8_grid_r  <= rot_side.grid;
    s8_wdata_r <= entry;
  end

  assign o_slot_we = s8_we_r;
  assign o_slot_addr = s8_grid_r;
  assign o_slot_wdata = s8_wdata_r;

  // Pipeline occupancy
  logic [ROTATE_LATENCY-1:0] rot_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_busy_r <= '0;
    end else begin
      rot_busy_r <= {rot_busy_r[ROTATE_LATENCY-2:0], s3_valid_r};
    end
  end

  assign o_idle = !s1_valid_r && !s2_valid_r && !s3_valid_r && (rot_busy_r == '0) && !s8_valid_r;

  // Checks
`ifndef SYNTHESIS
  logic [GRID_W-1:0] last_grid_r;
  logic first_pilot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_pilot_r <= 1'b1;
      last_grid_r   <= '0;
    end else if (i_start_store) begin
      first_pilot_r <= 1'b1;
    end else if (accept) begin
      first_pilot_r <= 1'b0;
      last_grid_r   <= i_pilot.grid;
    end
  end

  ap_grid_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && !first_pilot_r) |-> (i_pilot.grid > last_grid_r))
  else $error("vb_tint_store: pilots not in ascending grid order");

  ap_grid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_pilot.grid < ((own_mode_r == MODE_8K) ? GRID_W'(GRID_8K) : GRID_W'(GRID_2K))))
  else $error("vb_tint_store: grid position out of range");

  ap_pilot_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_pilot.scattered || i_pilot.continual))
  else $error("vb_tint_store: pilot is neither scattered nor continual");

  ap_scattered_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && i_pilot.scattered) |-> (i_pilot.grid[1:0] == desc_r[own_slot_r].pilot_phase))
  else $error("vb_tint_store: scattered pilot off the symbol's pilot phase");

  ap_no_start_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_store |-> !init_r)
  else $error("vb_tint_store: store started during the clear after reset");

  ap_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_store |-> o_idle)
  else $error("vb_tint_store: store started while pilots are in flight");

  ap_no_pilot_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_store |-> !accept)
  else $error("vb_tint_store: pilot taken in the cycle a store starts");

  ap_pilot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pilot_valid && !o_pilot_ready) |=> (i_pilot_valid && $stable(
      i_pilot
  )))
  else $error("vb_tint_store: pilot payload changed while stalled");
`endif

endmodule

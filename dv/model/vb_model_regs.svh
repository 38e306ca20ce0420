// APB register and table behaviour as seen at the port
class vb_reg_model;

  typedef enum {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_W1C,
    ACCESS_WO
  } access_e;

  typedef struct {
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } register_t;

  int num_branches;
  register_t map[logic [15:0]];
  logic [31:0] value[logic [15:0]];
  logic [31:0] table_word[logic [15:0]];

  function new(int num_branches);
    this.num_branches = num_branches;
    define(REG_ID, ACCESS_RO, ID_VALUE, '1);
    define(REG_BUILD, ACCESS_RO, 32'(num_branches) | (32'(TAP_MAX) << 8) | (32'(ITER_MAX) << 16),
           '1);
    define(REG_VERSION, ACCESS_RO, 32'h0000_0100, '1);
    define(REG_CTRL, ACCESS_RW, '0, 32'h0000_0F3F);
    define(REG_STATUS, ACCESS_RO, 32'h0000_0001, '1);
    define(REG_IRQ_STATUS, ACCESS_W1C, '0, 32'h0000_0007);
    define(REG_IRQ_ENABLE, ACCESS_RW, '0, 32'h0000_0007);
    define(REG_EST_CTRL, ACCESS_RW, 32'h2000_3000, 32'h3FFF_3F3F);
    define(REG_TAP_THRESH, ACCESS_RW, '0, '1);
    define(REG_LSE_THRESH, ACCESS_RW, '0, '1);
    define(REG_DD_CTRL, ACCESS_RW, 32'h0000_0100, 32'h0000_0FFF);
    define(REG_ACQ_CTRL, ACCESS_RW, 32'h0000_0408, 32'h0000_FF0F);
    define(REG_LOCK_CTRL, ACCESS_RW, 32'h0804_0A00, '1);
    define(REG_LOCK_VOTE, ACCESS_RW, 32'h0000_0007, 32'h0000_000F);
    define(REG_CFO_LOOP, ACCESS_RW, 32'h0000_0804, 32'h0000_1F1F);
    define(REG_SFO_LOOP, ACCESS_RW, 32'h0000_0A06, 32'h0000_1F1F);
    define(REG_WIN_CTRL, ACCESS_RW, 32'h0010_0010, 32'h0FFF_0FFF);
    define(REG_SCALE, ACCESS_RW, '0, 32'h0000_003F);
    define(REG_TPS_SYNC, ACCESS_RW, 32'h0000_35EE, 32'h0000_FFFF);
    define(REG_TABLE_SIZE, ACCESS_RW, '0, 32'h007F_00FF);
    define(REG_NOISE_CTRL, ACCESS_RW, 32'h0000_0004, 32'h0000_000F);
    define(REG_DD_TAP_THRESH, ACCESS_RW, '0, '1);
    define(REG_DD_LSE_THRESH, ACCESS_RW, '0, '1);
    define(REG_FALLBACK, ACCESS_RW, 32'h0000_0000, '1);
    foreach (status_registers[n]) define(status_registers[n], ACCESS_RO, '0, '1);
    define(REG_CNT_CLEAR, ACCESS_WO, '0, 32'h0000_0001);
    define(REG_SNAP_CTRL, ACCESS_RW, '0, 32'h0000_0003);
    reset();
  endfunction

  localparam logic [15:0] status_registers[26] = '{
      REG_TPS_BITS0,
      REG_TPS_BITS1,
      REG_TPS_BITS2,
      REG_TPS_MASK0,
      REG_TPS_MASK1,
      REG_TPS_MASK2,
      REG_FRAME,
      REG_MER,
      REG_OCC_LAST,
      REG_OCC_PEAK,
      REG_CNT_SYMBOLS,
      REG_CNT_DROP,
      REG_CNT_SLIP,
      REG_CNT_SAT,
      REG_CNT_LOSS,
      REG_TAP_STAT0,
      REG_TAP_STAT1,
      REG_CFO,
      REG_SFO,
      REG_WINDOW,
      REG_TAU_C,
      REG_SNAP_INFO0,
      REG_SNAP_INFO1,
      REG_CNT_FALLBACK,
      REG_CNT_ALIAS,
      REG_CNT_ALIAS_WIN
  };

  function void define(logic [15:0] address, access_e access, logic [31:0] reset,
                       logic [31:0] mask);
    map[address] = '{access : access, reset: reset, mask: mask};
  endfunction

  // Registers return to reset, tables keep their contents
  function void reset();
    foreach (map[address]) value[address] = map[address].reset;
  endfunction

  function int table_words(logic [15:0] base);
    case (base)
      TBL_SIGN_BASE: return TBL_SIGN_WORDS;
      TBL_CP_BASE: return TBL_CP_WORDS;
      TBL_TPS_BASE: return TBL_TPS_WORDS;
      TBL_COEF_BASE: return TBL_COEF_WORDS;
      TBL_KERNEL_BASE: return TBL_KERNEL_WORDS;
      default: return 0;
    endcase
  endfunction

  // Base of the table window holding an address, or 0 when there is none
  function logic [15:0] table_base(logic [15:0] address);
    logic [15:0] bases[5] = '{
        TBL_SIGN_BASE,
        TBL_CP_BASE,
        TBL_TPS_BASE,
        TBL_COEF_BASE,
        TBL_KERNEL_BASE
    };
    foreach (bases[n]) begin
      if (address >= bases[n] && address < bases[n] + 16'(4 * table_words(bases[n]))) begin
        return bases[n];
      end
    end
    return '0;
  endfunction

  function bit is_snapshot(logic [15:0] address);
    for (int b = 0; b < num_branches; b++) begin
      if (address >= TBL_SNAP_BASE + 16'(b * TBL_SNAP_STRIDE) &&
          address < TBL_SNAP_BASE + 16'(b * TBL_SNAP_STRIDE + 4 * TBL_SNAP_WORDS)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function logic [31:0] table_mask(logic [15:0] base);
    case (base)
      TBL_SIGN_BASE: return '1;
      TBL_CP_BASE, TBL_TPS_BASE: return 32'h0000_1FFF;
      TBL_COEF_BASE: return 32'h0000_FFFF;
      default: return 32'h0003_FFFF;
    endcase
  endfunction

  // Written fields above their limits are stored as the limit
  function logic [31:0] clamp(logic [15:0] address, logic [31:0] data);
    case (address)
      REG_EST_CTRL: begin
        if (data[5:0] > TAP_MAX) data[5:0] = 6'(TAP_MAX);
        if (data[13:8] > ITER_MAX) data[13:8] = 6'(ITER_MAX);
        if (data[29:16] > FFT_N_MAX) data[29:16] = 14'(FFT_N_MAX);
      end
      REG_DD_CTRL:
        if (data[11:8] == 0) data[11:8] = 4'd1;
        else if (data[11:8] > 12) data[11:8] = 4'd12;
      REG_ACQ_CTRL: if (data[3:0] > 8) data[3:0] = 4'd8;
      REG_TABLE_SIZE: begin
        if (data[7:0] > CP_MAX) data[7:0] = 8'(CP_MAX);
        if (data[22:16] > TPS_MAX) data[22:16] = 7'(TPS_MAX);
      end
      default: ;
    endcase
    return data;
  endfunction

  // One completed APB access. known is 0 where the read data depends on receiver state.
  function void access (bit write, logic [15:0] address, logic [31:0] wdata, logic [3:0] strobe,
                        bit stopped, output bit error, output logic [31:0] rdata, output bit known);
    logic [15:0] base;
    logic [31:0] merged;
    error = 1'b0;
    rdata = '0;
    known = 1'b1;

    if (address[1:0] != 2'b00) begin
      error = 1'b1;
      return;
    end

    // registers
    if (map.exists(address)) begin
      case (map[address].access)
        ACCESS_RO: begin
          if (write) error = 1'b1;
          else if (address == REG_ID || address == REG_BUILD || address == REG_VERSION)
            rdata = value[address];
          else if ((address == REG_SNAP_INFO1 || address == REG_TAP_STAT1) && num_branches == 1)
            rdata = '0;
          else known = 1'b0;
        end
        ACCESS_W1C: if (!write) known = 1'b0;
        ACCESS_WO:  ;
        default: begin
          if (address == REG_SNAP_CTRL) begin
            known = write;
          end else if (write) begin
            merged = value[address];
            for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = wdata[8*b+:8];
            value[address] = clamp(address, merged & map[address].mask);
          end else begin
            rdata = value[address];
          end
        end
      endcase
      return;
    end

    // snapshots, readable at any time
    if (is_snapshot(address)) begin
      if (write) error = 1'b1;
      else known = 1'b0;
      return;
    end

    // tables
    base = table_base(address);
    if (base == '0 || !stopped) begin
      error = 1'b1;
      return;
    end
    if (write) begin
      if (strobe != 4'b1111) error = 1'b1;
      else if (base == TBL_CP_BASE && (wdata[12:0] % 3) != 0) error = 1'b1;
      else if ((base == TBL_CP_BASE || base == TBL_TPS_BASE) && wdata[12:0] >= CARRIERS_8K)
        error = 1'b1;
      else table_word[address] = wdata & table_mask(base);
    end else if (table_word.exists(address)) begin
      rdata = table_word[address];
    end else begin
      known = 1'b0;
    end
  endfunction

endclass

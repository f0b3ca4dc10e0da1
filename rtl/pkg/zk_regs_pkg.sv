package zk_regs_pkg;

  import zk_build_pkg::*;
  import zk_pkg::*;

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  localparam logic [15:0] BLOCK_ID = 16'h5A4B;
  localparam logic [7:0] BLOCK_VERSION = 8'h10;

  // register addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOT_BANK = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_FORCE_CTRL = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FORCE_LAYER_A = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_IMPULSE_THRESHOLD = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_TOLERANCE = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOCK_HYSTERESIS = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_PATH_THRESHOLD = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TS_START_DELAY = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFO = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] ADDR_SFO = 16'h0064;
  localparam logic [APB_ADDR_W-1:0] ADDR_MER_A = 16'h0070;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMCC_INFO = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMCC_RAW_STATUS = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] ADDR_AC_STATUS = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMCC_CURRENT_A = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMCC_NEXT_A = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_TMCC_RAW_0 = 16'h00C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_AC_BITS_0 = 16'h0180;
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE_BASE = 16'h0200;

  // per-layer counters, one 16-byte group per layer
  typedef enum logic [1:0] {
    COUNT_RS_CORRECTED     = 2'd0,
    COUNT_RS_UNCORRECTABLE = 2'd1,
    COUNT_TS_DROPPED       = 2'd2,
    COUNT_TS_LATE          = 2'd3
  } zk_count_e;

  localparam int COUNT_KINDS = 4;
  localparam int COUNT_W = 32;

  // table windows, one 16-byte group per table
  localparam int TABLES = 9;
  localparam logic [3:0] TABLE_COUNT = 4'(TABLES);
  localparam logic [1:0] TABLE_WORD_INDEX = 2'd0;
  localparam logic [1:0] TABLE_WORD_DATA = 2'd1;

  // an owner may hold a table request this long behind its datapath
  localparam int TBUS_ACK_BOUND = 65536;

  // raw TMCC frame and AC capture windows
  localparam int TMCC_RAW_WORDS = (TMCC_BITS + APB_DATA_W - 1) / APB_DATA_W;
  localparam int AC_BITS_MAX = SEGMENTS_MAX * 24;
  localparam int AC_WORDS = (AC_BITS_MAX + APB_DATA_W - 1) / APB_DATA_W;
  localparam int AC_BITS = SEGMENTS * 24;
  localparam int AC_COUNT_W = 9;
  localparam logic [3:0] TMCC_RAW_WORD_COUNT = 4'(TMCC_RAW_WORDS);
  localparam logic [3:0] AC_WORD_COUNT = 4'(AC_WORDS);

  localparam int FREQ_W = 24;
  localparam int MER_W = 16;

  // interrupt status bits
  localparam int IRQ_FRAME_LOCK = 0;
  localparam int IRQ_LOCK_LOST = 1;
  localparam int IRQ_PARAM_SWITCH = 2;
  localparam int IRQ_PARAM_MISMATCH = 3;
  localparam int IRQ_SYMBOL_OVERRUN = 4;
  localparam int IRQ_TMCC_FRAME = 5;
  localparam int IRQ_AC_CAPTURE = 6;
  localparam int IRQ_TS_DROP = 7;
  localparam int IRQ_CFG_TMCC_CODE = 8;
  localparam int IRQ_CFG_TDI_REGION = 9;
  localparam int IRQ_CFG_SLOT_BANK = 10;
  localparam int IRQ_SLOT_SWITCH = 11;
  localparam int IRQ_BITS = 12;

  // register fields
  localparam int CTRL_DP_RESET = 0;
  localparam int CTRL_COMMIT = 1;

  localparam int FORCE_MODE_EN = 0;
  localparam int FORCE_GI_EN = 1;
  localparam int FORCE_FRAME_EN = 2;
  localparam int FORCE_PARAMS_EN = 3;
  localparam int FORCE_MODE_LSB = 4;
  localparam int FORCE_GI_LSB = 6;
  localparam int FORCE_FRAME_SYMBOL_LSB = 8;
  localparam int FORCE_PARTIAL_FLAG = 16;
  localparam int FORCE_PARTIAL_RX = 17;

  localparam int LAYER_MOD_LSB = 0;
  localparam int LAYER_RATE_LSB = 4;
  localparam int LAYER_INTERLEAVE_LSB = 8;
  localparam int LAYER_SEGMENTS_LSB = 12;

  localparam int SLOT_ACTIVE = 0;
  localparam int SLOT_READY_0 = 4;
  localparam int SLOT_SOURCE_0 = 5;
  localparam int SLOT_READY_1 = 8;
  localparam int SLOT_SOURCE_1 = 9;

  localparam int CAPTURE_VALID = 0;
  localparam int CAPTURE_MISSED = 1;

  // reset values of the tuning registers
  localparam logic [7:0] IMPULSE_THRESHOLD_RESET = 8'h80;
  localparam logic [3:0] SYNC_TOLERANCE_RESET = 4'd2;
  localparam logic [3:0] LOCK_HYSTERESIS_RESET = 4'd4;
  // 10^(-13/10) in unsigned 0.16 format
  localparam logic [15:0] PATH_THRESHOLD_RESET = 16'd3285;
  localparam logic [7:0] TS_START_DELAY_RESET = 8'd16;

  // switch that a prepared slot-map bank waits for
  typedef enum logic {
    SWITCH_COUNTDOWN = 1'b0,
    SWITCH_COMMIT    = 1'b1
  } zk_switch_src_e;

  typedef struct packed {
    logic                 active;
    logic [1:0]           ready;
    zk_switch_src_e [1:0] source;
  } zk_slot_bank_t;

  // committed force set
  typedef struct packed {
    logic          mode_en;
    zk_mode_e      mode;
    logic          gi_en;
    zk_gi_e        gi;
    logic          frame_en;
    zk_symbol_t    frame_symbol;
    logic          params_en;
    zk_param_set_t params;
  } zk_force_t;

  // laid out as in the register, gi in the low nibble
  typedef struct packed {
    logic [3:0] frame;
    logic [3:0] sp;
    logic [3:0] offset;
    logic [3:0] gi;
  } zk_lock_hysteresis_t;

  typedef struct packed {
    logic [7:0]          impulse_threshold;
    logic [3:0]          sync_tolerance;
    zk_lock_hysteresis_t lock_hysteresis;
    logic [15:0]         path_threshold;
    logic [7:0]          ts_start_delay;
  } zk_tuning_t;

  // lock per acquisition stage
  typedef struct packed {
    logic gi;
    logic offset;
    logic sp;
    logic frame;
  } zk_lock_t;

  // single-cycle event pulses from the units
  typedef struct packed {
    logic param_switch;
    logic param_mismatch;
    logic symbol_overrun;
    logic cfg_tmcc_code;
    logic cfg_tdi_region;
    logic cfg_slot_bank;
  } zk_events_t;

  typedef struct packed {
    logic [LAYERS-1:0] rs_corrected;
    logic [LAYERS-1:0] rs_uncorrectable;
    logic [LAYERS-1:0] ts_dropped;
    logic [LAYERS-1:0] ts_late;
  } zk_layer_events_t;

  typedef struct packed {
    zk_param_set_t current;
    zk_param_set_t next;
    logic [3:0]    countdown;
    zk_epoch_t     epoch;
    logic          alarm;
    logic [1:0]    system;
  } zk_tmcc_info_t;

  // word image of one layer's parameters
  function automatic logic [APB_DATA_W-1:0] layer_word(input zk_layer_param_t layer);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[LAYER_MOD_LSB+:3] = layer.modulation;
    word[LAYER_RATE_LSB+:3] = layer.rate;
    word[LAYER_INTERLEAVE_LSB+:2] = layer.interleave;
    word[LAYER_SEGMENTS_LSB+:4] = layer.segments;
    return word;
  endfunction

  // reserved bits of a layer word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic zk_layer_param_t word_layer(input logic [APB_DATA_W-1:0] word);
    zk_layer_param_t layer;
    layer.modulation = zk_mod_e'(word[LAYER_MOD_LSB+:3]);
    layer.rate = zk_rate_e'(word[LAYER_RATE_LSB+:3]);
    layer.interleave = word[LAYER_INTERLEAVE_LSB+:2];
    layer.segments = word[LAYER_SEGMENTS_LSB+:4];
    return layer;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // byte lanes of a write
  function automatic logic [APB_DATA_W-1:0] strobe_merge(input logic [APB_DATA_W-1:0] old_word,
                                                         input logic [APB_DATA_W-1:0] new_word,
                                                         input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] word;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      word[lane*8+:8] = strobe[lane] ? new_word[lane*8+:8] : old_word[lane*8+:8];
    end
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] strobe_mask(input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] mask;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      mask[lane*8+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

endpackage

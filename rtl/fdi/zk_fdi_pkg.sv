package zk_fdi_pkg;

  import zk_pkg::*;

  localparam int POS_W = 9;
  localparam int SEG_CELLS_MAX = 384;
  localparam int TABLE_STRIDE = 512;
  localparam int RAND_DEPTH = 3 * TABLE_STRIDE;
  localparam int RAND_ADDR_W = 11;
  localparam int COUNT_W = 4;
  localparam int OFFSET_W = 6;
  localparam int OUT_FIFO_DEPTH = 12;
  localparam int READ_STAGES = 7;

  typedef logic [POS_W-1:0] zk_fdi_pos_t;
  typedef logic [COUNT_W-1:0] zk_fdi_count_t;
  typedef logic signed [OFFSET_W-1:0] zk_fdi_offset_t;

  // input tag fields the write side uses
  typedef struct packed {
    logic        symbol_start;
    logic        frame_start;
    zk_frame_t   frame;
    zk_symbol_t  symbol;
    zk_carrier_t carrier;
    zk_segment_t segment;
    zk_epoch_t   epoch;
    logic        impulse;
    logic        valid;
  } zk_fdi_in_tag_t;

  // configuration a symbol is read with
  typedef struct packed {
    zk_mode_e      mode;
    zk_param_set_t set;
  } zk_fdi_config_t;

  // tag fields shared by every cell of a symbol
  typedef struct packed {
    zk_symbol_t symbol;
    logic       frame_start;
    zk_frame_t  frame;
    zk_epoch_t  epoch;
    logic       impulse;
    logic       valid;
  } zk_fdi_meta_t;

  // a group as a list of layer ranges: segment G[x] = x + offset of the last
  // member layer whose prefix is at most x
  typedef struct packed {
    logic [LAYERS_MAX-1:0]               member;
    zk_fdi_count_t [LAYERS_MAX-1:0]      prefix;
    logic [LAYERS_MAX-1:0][OFFSET_W-1:0] offset;
    zk_fdi_count_t                       size;
  } zk_fdi_group_t;

  localparam zk_fdi_group_t GROUP_ALONE = '{
      member: 3'b001,
      prefix: '0,
      offset: '0,
      size: zk_fdi_count_t'(1)
  };

  // cells of a mixed coherent group come on the 64QAM scale and are brought back to the
  // scale of their own modulation, round(1024 KQ / KQ(64QAM))
  localparam int SCALE_W = 10;
  localparam int SCALE_SHIFT = 10;
  localparam logic [SCALE_W-1:0] SCALE_QPSK = 10'd447;
  localparam logic [SCALE_W-1:0] SCALE_16QAM = 10'd999;

  // mer over 2^MER_CELLS_LOG2 cells of a layer, on values with MER_FRAC_W bits below the
  // cell's own grid
  localparam int MER_CELLS_LOG2 = 12;
  localparam int MER_FRAC_W = 4;
  localparam int MER_IQ_W = CELL_IQ_W + MER_FRAC_W;
  localparam int MER_VALUE_W = 16;
  localparam int MER_LOG_W = 8;

  // round(256 log2(4096 Pref)) for the mean grid power Pref, plus 256 x 8 for the fraction
  localparam int MER_C_W = 14;
  localparam logic [MER_C_W-1:0] MER_C_QPSK = 14'd7936;
  localparam logic [MER_C_W-1:0] MER_C_16QAM = 14'd8530;
  localparam logic [MER_C_W-1:0] MER_C_64QAM = 14'd8548;
  localparam logic [9:0] MER_DB_PER_LOG2 = 10'd771;

  // round(256 log2(1 + (f + 0.5) / 64))
  localparam logic [MER_LOG_W-1:0] MER_LOG_MANTISSA[64] = '{
      8'd3,
      8'd9,
      8'd14,
      8'd20,
      8'd25,
      8'd30,
      8'd36,
      8'd41,
      8'd46,
      8'd51,
      8'd56,
      8'd61,
      8'd66,
      8'd71,
      8'd75,
      8'd80,
      8'd85,
      8'd89,
      8'd94,
      8'd98,
      8'd103,
      8'd107,
      8'd111,
      8'd116,
      8'd120,
      8'd124,
      8'd128,
      8'd132,
      8'd136,
      8'd140,
      8'd144,
      8'd148,
      8'd152,
      8'd155,
      8'd159,
      8'd163,
      8'd167,
      8'd170,
      8'd174,
      8'd178,
      8'd181,
      8'd185,
      8'd188,
      8'd192,
      8'd195,
      8'd198,
      8'd202,
      8'd205,
      8'd208,
      8'd212,
      8'd215,
      8'd218,
      8'd221,
      8'd224,
      8'd228,
      8'd231,
      8'd234,
      8'd237,
      8'd240,
      8'd243,
      8'd246,
      8'd249,
      8'd252,
      8'd255
  };

  // modulation of the cell's layer and whether its scale is brought back
  typedef struct packed {
    zk_mod_e modulation;
    logic    rescale;
  } zk_fdi_class_t;

  function automatic zk_fdi_pos_t data_carriers(input zk_mode_e mode);
    return zk_fdi_pos_t'(seg_data_carriers(mode));
  endfunction

endpackage

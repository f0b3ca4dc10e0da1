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

  function automatic zk_fdi_pos_t data_carriers(input zk_mode_e mode);
    return zk_fdi_pos_t'(seg_data_carriers(mode));
  endfunction

endpackage

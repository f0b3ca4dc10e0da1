package zk_tmcc_pkg;

  import zk_build_pkg::*;
  import zk_pkg::*;

  // previous-value RAM, one word per item position of a symbol
  localparam int ITEMS = SMALL_BUILD ? 256 : 1024;
  localparam int ITEM_ADDR_W = $clog2(ITEMS);
  localparam int PRODUCT_SHIFT = 12;
  localparam int PRODUCT_W = 21;
  localparam int SUM_W = 32;

  // sync word B1..B16, B1 in the top bit
  localparam logic [15:0] SYNC_W0 = 16'h35EE;
  localparam int SYNC_INDEX = 16;
  localparam int TYPE_INDEX = 19;
  localparam int TYPE_BITS = 3;
  localparam int HEAD_BITS = 16 + TYPE_BITS;
  localparam int PARSE_INDEX = 121;
  localparam int LAST_INDEX = SYMBOLS_PER_FRAME - 1;

  // field positions in the frame
  localparam int B_SYSTEM = 20;
  localparam int B_COUNTDOWN = 22;
  localparam int B_ALARM = 26;
  localparam int B_CURRENT = 27;
  localparam int B_NEXT = 67;
  localparam int SET_BITS = 40;
  localparam int LAYER_BITS = 13;

  // code table
  localparam int CODE_FIELDS = 4;
  localparam int CODE_ENTRIES = 64;
  localparam int CODE_ADDR_W = 6;
  localparam int CODE_ENTRY_W = 5;
  localparam int PARSE_STEPS = 2 * LAYERS_MAX * CODE_FIELDS;

  typedef enum logic [1:0] {
    FIELD_MODULATION = 2'd0,
    FIELD_RATE       = 2'd1,
    FIELD_INTERLEAVE = 2'd2,
    FIELD_SEGMENTS   = 2'd3
  } zk_tmcc_field_e;

  // segments with a layout choice of their own, the small build receives 0 and its neighbours 1, 2
  localparam int CHOICE_SEGMENTS = SMALL_BUILD ? 3 : SEGMENTS_MAX;

  typedef enum logic [1:0] {
    LAYOUT_NONE = 2'd0,
    LAYOUT_COH  = 2'd1,
    LAYOUT_DIF  = 2'd2
  } zk_tmcc_layout_e;

  // per-segment bits of one symbol, index 0 under the coherent and 1 under the differential layout
  typedef struct packed {
    logic [1:0][CHOICE_SEGMENTS-1:0] bit_value;
    logic [1:0][CHOICE_SEGMENTS-1:0] erased;
  } zk_tmcc_segment_bits_t;

  // one detected symbol
  typedef struct packed {
    logic       bit_value;
    logic       erased;
    logic [7:0] seq;
    zk_symbol_t symbol;
  } zk_tmcc_symbol_t;

  // per-field erasures of one frame
  typedef struct packed {
    logic system;
    logic countdown;
    logic alarm;
    logic current;
    logic next;
  } zk_tmcc_erased_t;

  // first bit of field f of layer l in a set
  function automatic int field_offset(input int layer, input int field);
    return 1 + LAYER_BITS * layer + 3 * field;
  endfunction

  function automatic int field_width(input int field);
    return (field == 3) ? 4 : 3;
  endfunction

  // segments of a layer as used for positions, the partial flag plays no part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] layer_start(input zk_param_set_t set, input int layer);
    logic [4:0] start;
    start = '0;
    for (int earlier = 0; earlier < layer; earlier++) begin
      start = start + 5'(set.layer[earlier].segments);
    end
    return start;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // layout of a segment under a parameter set as zk_pilot derives it, from modulations and counts
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic zk_tmcc_layout_e set_layout(input zk_param_set_t set, input int segment);
    logic [4:0] bound;
    logic [4:0] count;
    logic found;
    zk_tmcc_layout_e layout;
    bound  = '0;
    found  = 1'b0;
    layout = LAYOUT_NONE;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      count = (set.layer[layer].segments == 4'd15) ? 5'd0 : {1'b0, set.layer[layer].segments};
      bound = bound + count;
      if (!found && (5'(unsigned'(segment)) < bound)) begin
        found = 1'b1;
        case (set.layer[layer].modulation)
          MOD_DQPSK: layout = LAYOUT_DIF;
          MOD_QPSK, MOD_16QAM, MOD_64QAM: layout = LAYOUT_COH;
          MOD_NONE: layout = LAYOUT_NONE;
          default: layout = LAYOUT_NONE;
        endcase
      end
    end
    return layout;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage

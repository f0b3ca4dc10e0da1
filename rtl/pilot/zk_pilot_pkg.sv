package zk_pilot_pkg;

  import zk_build_pkg::*;
  import zk_pkg::*;

  localparam int OFFSET_MAX = 32;
  localparam int CANDIDATES = 2 * OFFSET_MAX + 1;
  localparam int ACC_W = 32;
  localparam int SP_COUNT_W = 9;
  localparam int PROD_W = 33;
  localparam int Q_W = 18;
  localparam int ANGLE_W = 16;
  localparam int CORDIC_W = 36;
  localparam int CORDIC_STEPS = 16;
  localparam int FIFO_DEPTH = 16;
  localparam int SETTLE_SYMBOLS = 3;
  localparam int LOCK_CONFIRM = 2;
  localparam int OFFSET_SYMBOLS = 4;

  // table RAMs
  localparam int POS_DEPTH = 624;
  localparam int POS_ADDR_W = 10;
  localparam int REF_DEPTH = 768;
  localparam int REF_ADDR_W = 10;

  // symbol banks hold one received range
  localparam int BANK_DEPTH = SMALL_BUILD ? 576 : CARRIERS_MAX;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  // table codes
  localparam logic [1:0] CODE_NONE = 2'd0;
  localparam logic [1:0] CODE_TMCC = 2'd1;
  localparam logic [1:0] CODE_AC = 2'd2;
  localparam logic [1:0] CODE_CP = 2'd3;

  typedef struct packed {
    zk_cplx_t    value;
    zk_carrier_t carrier;
    zk_segment_t segment;
    logic [1:0]  code_coh;
    logic [1:0]  code_dif;
    zk_symbol_t  symbol;
    logic [7:0]  seq;
    logic        impulse;
    logic        last;
  } zk_pilot_tm_t;

  // what the walker knows about one carrier position
  typedef struct packed {
    logic        inband;
    logic        band_edge;
    zk_segment_t segment;
    logic [1:0]  code_coh;
    logic [1:0]  code_dif;
    logic [3:0]  k12;
    logic        wi;
  } zk_pilot_class_t;

  // segment number at each position from the lowest frequency
  function automatic zk_segment_t segment_at(input logic [3:0] position);
    zk_segment_t segment;
    case (position)
      4'd0: segment = 4'd11;
      4'd1: segment = 4'd9;
      4'd2: segment = 4'd7;
      4'd3: segment = 4'd5;
      4'd4: segment = 4'd3;
      4'd5: segment = 4'd1;
      4'd6: segment = 4'd0;
      4'd7: segment = 4'd2;
      4'd8: segment = 4'd4;
      4'd9: segment = 4'd6;
      4'd10: segment = 4'd8;
      4'd11: segment = 4'd10;
      default: segment = 4'd12;
    endcase
    return segment;
  endfunction

  // table entries per segment
  function automatic logic [4:0] pos_entries(input zk_mode_e mode);
    logic [4:0] entries;
    case (mode)
      MODE_1:  entries = 5'd7;
      MODE_2:  entries = 5'd14;
      MODE_3:  entries = 5'd27;
      default: entries = 5'd27;
    endcase
    return entries;
  endfunction

  // word of a position entry: B(mode) + W s + e
  function automatic logic [POS_ADDR_W-1:0] pos_addr(input zk_mode_e mode, input zk_segment_t seg,
                                                     input logic [4:0] entry);
    logic [POS_ADDR_W-1:0] s;
    logic [POS_ADDR_W-1:0] e;
    logic [POS_ADDR_W-1:0] address;
    s = POS_ADDR_W'(seg);
    e = POS_ADDR_W'(entry);
    case (mode)
      MODE_1:  address = (s << 3) - s + e;
      MODE_2:  address = 10'd91 + (s << 4) - (s << 1) + e;
      MODE_3:  address = 10'd273 + (s << 5) - (s << 2) - s + e;
      default: address = 10'd273 + (s << 5) - (s << 2) - s + e;
    endcase
    return address;
  endfunction

endpackage

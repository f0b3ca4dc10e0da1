package zk_demap_pkg;

  import zk_pkg::*;

  localparam int DEMAP_LAYERS = zk_build_pkg::LAYERS;
  localparam int DEMAP_LAYER_W = (DEMAP_LAYERS > 1) ? $clog2(DEMAP_LAYERS) : 1;

  // bits per cell and per axis
  localparam int CELL_BITS_MAX = 6;
  localparam int AXIS_BITS_MAX = 3;
  localparam int CELL_BITS_W = 3;

  // bit deinterleave lines
  localparam int LINE_FULL = 120;
  localparam int LINE_DEPTH = 360;
  localparam int LINE_ADDR_W = 9;
  localparam int LINE_PTR_W = 7;
  localparam int FILL_W = 7;

  // previous-symbol store, one cell per data carrier of the build
  localparam int SEG_DATA_CARRIERS_MAX = 384;
  localparam int PREV_DEPTH = zk_build_pkg::SEGMENTS * SEG_DATA_CARRIERS_MAX;
  localparam int PREV_ADDR_W = $clog2(PREV_DEPTH);
  localparam int SEG_SUM_W = 6;
  localparam int SPAN_W = 15;

  // output buffer and credit
  localparam int OUT_DEPTH = 8;
  localparam int OUT_PTR_W = 3;
  localparam int OUT_COUNT_W = 4;
  localparam int RESERVE_W = 5;
  localparam int PHASE_W = 3;

  // tables
  localparam int QAM64_BRANCHES = 6;
  localparam int QAM64_DELAY_W = 7;
  localparam int DQPSK_ENTRIES = 4;
  localparam int DQPSK_STEP_W = 3;
  localparam int QUADRANT_W = 2;

  // llr m = min(7, (mag * f * 2^(csi >> 1) + 2^24) >> 25) with mag = |delta| * 2^(18 - R)
  // and f = 128, or 181 for an odd csi; the shift leaves the half step for rounding
  localparam int DELTA_W = 19;
  localparam int DELTA_SHIFT = 24;
  localparam int LLR_MAX = 7;
  localparam int PRODUCT_W = 2 * CELL_IQ_W;
  localparam int CORR_W = PRODUCT_W + 2;

  typedef logic [QUADRANT_W-1:0] zk_quadrant_t;

  // one branch of a layer's line ram
  typedef struct packed {
    logic [LINE_PTR_W-1:0]  length;
    logic [LINE_ADDR_W-1:0] base;
  } zk_line_branch_t;

  typedef zk_line_branch_t [CELL_BITS_MAX-1:0] zk_line_layout_t;

  // cell on its way from the start decision to the line stage
  typedef struct packed {
    zk_btag_t tag;
    zk_mod_e  modulation;
    zk_rate_e rate;
    logic     start;
    logic     stop;
    logic     has_reference;
  } zk_demap_item_t;

  // per-layer state of the start decision and the dqpsk position
  typedef struct packed {
    logic                   running;
    zk_mod_e                modulation;
    zk_rate_e               rate;
    logic [PREV_ADDR_W-1:0] first;
    logic [PREV_ADDR_W-1:0] last;
    logic [PREV_ADDR_W-1:0] position;
    logic                   has_reference;
  } zk_demap_front_t;

  localparam zk_demap_front_t FRONT_IDLE = '{
      running: 1'b0,
      modulation: MOD_NONE,
      rate: RATE_NONE,
      first: '0,
      last: '0,
      position: '0,
      has_reference: 1'b0
  };

  // per-layer state of the line stage
  typedef struct packed {
    logic [FILL_W-1:0]                        fill;
    logic [CELL_BITS_MAX-1:0][LINE_PTR_W-1:0] pointer;
  } zk_demap_line_ctx_t;

  function automatic logic [CELL_BITS_W-1:0] cell_bits(input zk_mod_e modulation);
    logic [CELL_BITS_W-1:0] bits;
    case (modulation)
      MOD_DQPSK: bits = 3'd2;
      MOD_QPSK:  bits = 3'd2;
      MOD_16QAM: bits = 3'd4;
      MOD_64QAM: bits = 3'd6;
      MOD_NONE:  bits = 3'd2;
      default:   bits = 3'd2;
    endcase
    return bits;
  endfunction

  // fixed line layouts: qpsk and dqpsk (120, 0), 16qam (120, 80, 40, 0)
  function automatic zk_line_layout_t fixed_layout(input zk_mod_e modulation);
    zk_line_layout_t layout;
    layout = '0;
    layout[0].length = LINE_PTR_W'(LINE_FULL);
    if (modulation == MOD_16QAM) begin
      layout[1] = '{length: LINE_PTR_W'(80), base: LINE_ADDR_W'(120)};
      layout[2] = '{length: LINE_PTR_W'(40), base: LINE_ADDR_W'(200)};
      layout[3] = '{length: LINE_PTR_W'(0), base: LINE_ADDR_W'(240)};
    end
    return layout;
  endfunction

  // transmitted bits per puncture period
  function automatic logic [PHASE_W:0] period_bits(input zk_rate_e rate);
    logic [PHASE_W:0] bits;
    case (rate)
      RATE_1_2:  bits = 4'd2;
      RATE_2_3:  bits = 4'd3;
      RATE_3_4:  bits = 4'd4;
      RATE_5_6:  bits = 4'd6;
      RATE_7_8:  bits = 4'd8;
      RATE_NONE: bits = 4'd2;
      default:   bits = 4'd2;
    endcase
    return bits;
  endfunction

  // positions of the period that carry an X (G1) bit, position 0 first
  function automatic logic [7:0] x_positions(input zk_rate_e rate);
    logic [7:0] positions;
    case (rate)
      RATE_1_2:  positions = 8'b0000_0001;
      RATE_2_3:  positions = 8'b0000_0001;
      RATE_3_4:  positions = 8'b0000_1001;
      RATE_5_6:  positions = 8'b0010_1001;
      RATE_7_8:  positions = 8'b1010_0001;
      RATE_NONE: positions = 8'b0000_0001;
      default:   positions = 8'b0000_0001;
    endcase
    return positions;
  endfunction

  // restart pulse of a tag's layer, none for a layer the build lacks
  function automatic logic restart_of(input zk_layer_e layer,
                                      input logic [DEMAP_LAYERS-1:0] restart);
    logic found;
    found = 1'b0;
    for (int index = 0; index < DEMAP_LAYERS; index++) begin
      if (int'(layer) == index && restart[index]) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic rate_known(input zk_rate_e rate);
    return rate inside {RATE_1_2, RATE_2_3, RATE_3_4, RATE_5_6, RATE_7_8};
  endfunction

endpackage

package zk_demap_pkg;

  import zk_pkg::*;

  localparam int DEMAP_LAYERS = zk_build_pkg::LAYERS;
  localparam int DEMAP_LAYER_W = (DEMAP_LAYERS > 1) ? $clog2(DEMAP_LAYERS) : 1;

  // bit deinterleave lines
  localparam int LINE_FULL = 120;
  localparam int LINE_DEPTH = 360;
  localparam int LINE_ADDR_W = 9;
  localparam int LINE_PTR_W = 7;
  localparam int FILL_W = 7;

  // pipeline and output buffer
  localparam int CELL_BITS_MAX = 6;
  localparam int QPSK_BITS = 2;
  localparam int QPSK_INTERVAL = 2;
  localparam int INTERVAL_W = 4;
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

  // soft bit weighting: divisor 2^12 puts a noiseless QPSK point at 4 for CSI 8
  localparam int QPSK_LLR_SHIFT = 12;
  localparam int WEIGHTED_W = CELL_IQ_W + 16;

  typedef struct packed {
    logic                  running;
    zk_mod_e               modulation;
    zk_rate_e              rate;
    logic [FILL_W-1:0]     fill;
    logic [LINE_PTR_W-1:0] pointer;
  } zk_demap_ctx_t;

  // transmitted bits per puncture period
  function automatic logic [PHASE_W:0] period_bits(input zk_rate_e rate);
    case (rate)
      RATE_1_2:  return 4'd2;
      RATE_2_3:  return 4'd3;
      RATE_3_4:  return 4'd4;
      RATE_5_6:  return 4'd6;
      RATE_7_8:  return 4'd8;
      RATE_NONE: return 4'd2;
      default:   return 4'd2;
    endcase
  endfunction

  // positions of the period that carry an X (G1) bit, position 0 first
  function automatic logic [7:0] x_positions(input zk_rate_e rate);
    case (rate)
      RATE_1_2:  return 8'b0000_0001;
      RATE_2_3:  return 8'b0000_0001;
      RATE_3_4:  return 8'b0000_1001;
      RATE_5_6:  return 8'b0010_1001;
      RATE_7_8:  return 8'b1010_0001;
      RATE_NONE: return 8'b0000_0001;
      default:   return 8'b0000_0001;
    endcase
  endfunction

  function automatic logic rate_known(input zk_rate_e rate);
    return rate inside {RATE_1_2, RATE_2_3, RATE_3_4, RATE_5_6, RATE_7_8};
  endfunction

endpackage

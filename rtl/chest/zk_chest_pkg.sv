package zk_chest_pkg;

  import zk_pkg::*;

  // stored and computed widths
  localparam int Y_W = 11;
  localparam int P_W = 12;
  localparam int A_W = 14;
  localparam int T_W = 17;
  localparam int H_W = 15;
  localparam int Z_W = 27;
  localparam int U_W = 30;
  localparam int SUM_W = 31;
  localparam int EXP_W = 8;
  localparam int LZ_W = 5;
  localparam int TAPS = 8;
  localparam int TAP_W = 14;
  localparam int COLUMN_W = 12;
  localparam int SHIFTS = 32;
  localparam int SHIFT_W = $clog2(SHIFTS);
  // stored tap rows: phase 1 of every variant, then phase 2 of variants 2 and 3
  localparam int FILTER_ROWS = 6;
  localparam int PATH_POS_W = 13;

  // RAM depths, the small build covers the center segment and a margin of 63 carriers
  localparam int DATA_DEPTH_SMALL = 558;
  localparam int COL_DEPTH_SMALL = 186;
  localparam int COL_DEPTH_LARGE = 1873;

  // output carrier trails the input carrier by this many steps
  localparam int LAG = 16;

  // clocks per step, over which the filter and the equalizer share their multipliers
  localparam int STEP_CLOCKS = 8;

  // CSI in half bits of log2 |H|^2, its code at the pilot reference and the base offset
  localparam int CSI_AVERAGE = 14;
  localparam int CSI_BASE_OFFSET = 4 * CSI_AVERAGE + 2 - 16;
  localparam int CSI_BASE_W = 14;
  localparam int DQPSK_CSI = 12;
  localparam int PILOT_SUM_W = 30;
  localparam int PILOT_COUNT_W = 9;
  // the CSI reference averages the pilot level over about 2^CSI_REF_SHIFT symbols
  localparam int CSI_REF_SHIFT = 5;
  localparam int CSI_REF_FRAC = 5;
  localparam int CSI_REF_W = CSI_BASE_W + CSI_REF_FRAC;
  localparam int LOG8_W = LZ_W + 3;
  localparam int FIFO_DEPTH = 8;

  // constellation scale KQ = round(64 * 8 N G / 3)
  localparam logic [14:0] KQ_QPSK = 15'd7723;
  localparam logic [14:0] KQ_16QAM = 15'd17270;
  localparam logic [14:0] KQ_64QAM = 15'd17697;

  typedef struct packed {
    logic signed [Y_W-1:0] re;
    logic signed [Y_W-1:0] im;
  } zk_chest_y_t;

  typedef struct packed {
    logic signed [T_W-1:0] re;
    logic signed [T_W-1:0] im;
  } zk_chest_t_t;

  typedef struct packed {
    logic signed [H_W-1:0] re;
    logic signed [H_W-1:0] im;
  } zk_chest_h_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } zk_chest_tap_t;

  // column part of a pipeline step
  typedef struct packed {
    logic                  first;
    logic                  has_col;
    logic                  present;
    logic [1:0]            age;
    logic                  bank_last;
    logic signed [EXP_W:0] shift_last;
    logic signed [EXP_W:0] shift_prev;
    logic                  impulse_last;
    logic                  impulse_prev;
    logic [1:0]            out_phase;
    logic [SHIFT_W-1:0]    shift;
    logic                  capture;
    logic [COLUMN_W-1:0]   column;
  } zk_chest_col_t;

  // one step of the pipeline
  typedef struct packed {
    logic                    has_in;
    logic                    in_last;
    logic                    in_data;
    logic                    in_pilot;
    logic [1:0]              mode_shift;
    zk_segment_t             in_segment;
    zk_chest_y_t             in_y;
    logic                    in_impulse;
    logic signed [EXP_W-1:0] in_exp;
    zk_chest_col_t           col;
    logic                    has_out;
    zk_segment_t             out_segment;
    zk_layer_e               out_layer;
    logic                    out_whole;
    logic                    out_valid;
    logic                    out_impulse;
    logic                    out_frame;
    zk_frame_t               out_frame_number;
    zk_symbol_t              out_symbol;
    zk_epoch_t               out_epoch;
    logic signed [EXP_W-1:0] out_exp;
  } zk_chest_step_t;

  // what an output carrier needs besides its arithmetic
  typedef struct packed {
    logic       out;
    logic       first;
    logic       coherent;
    logic       erase;
    zk_mod_e    modulation;
    logic [5:0] dq_shift;
    zk_tag_t    tag;
  } zk_chest_meta_t;

  function automatic logic [LZ_W-1:0] msb_index(input logic [31:0] value);
    logic [LZ_W-1:0] index;
    index = '0;
    for (int bit_pos = 0; bit_pos < 32; bit_pos++) begin
      if (value[bit_pos]) index = LZ_W'(unsigned'(bit_pos));
    end
    return index;
  endfunction

  // 8 log2 from the leading one and the three bits below it, 0 for 0
  function automatic logic [LOG8_W-1:0] log8(input logic [31:0] value);
    logic [LZ_W-1:0] index;
    // only the three bits below the leading one are used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] normalized;
    /* verilator lint_on UNUSEDSIGNAL */
    index = msb_index(value);
    normalized = value << (LZ_W'(unsigned'(31)) - index);
    return {index, normalized[30:28]};
  endfunction

endpackage

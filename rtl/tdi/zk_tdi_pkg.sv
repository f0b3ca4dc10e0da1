package zk_tdi_pkg;

  import zk_pkg::*;

  // region of one data segment, the most any mode needs (mode 1 with I = 16)
  localparam int REGION_CELLS = 72960;

  // delay table entries per mode
  localparam int TABLE_STRIDE = 512;
  localparam int TABLE_MODES = 3;

  localparam int CELL_W = $bits(zk_cell_t);
  localparam int CELLS_PER_WORD = 4;
  localparam int LANE_W = $clog2(CELLS_PER_WORD);

  // delay factor, delay in symbols, pointer and symbol count since restart
  localparam int FACTOR_W = 7;
  localparam int DELAY_W = FACTOR_W + 4;
  localparam int POINTER_W = DELAY_W;
  localparam int AGE_W = DELAY_W;

  localparam int ICODE_W = 2;

  // log2 of I for an interleave code, valid for codes 1 to 3
  function automatic logic [2:0] interleave_shift(input zk_mode_e mode, input logic [1:0] code);
    logic [2:0] shift;
    case (mode)
      MODE_1:  shift = 3'(code) + 3'd1;
      MODE_2:  shift = 3'(code);
      MODE_3:  shift = 3'(code) - 3'd1;
      default: shift = 3'(code) - 3'd1;
    endcase
    return shift;
  endfunction

endpackage

package zk_sync_pkg;

  import zk_build_pkg::*;
  import zk_pkg::*;

  // strobe spacing and correlator slot
  localparam int SYNC_MIN_SPACING = 24;
  localparam int SLOT_CLOCKS = 12;

  // memories
  localparam int DELAY_LOG2 = FFT_LOG2_MAX;
  localparam int PROD_LOG2 = FFT_LOG2_MAX - 2;
  localparam int DELAY_DEPTH = 1 << DELAY_LOG2;
  localparam int PROD_DEPTH = 1 << PROD_LOG2;
  localparam int AVERAGE_DEPTH = (1 << FFT_LOG2_MAX) + (1 << (FFT_LOG2_MAX - 2));

  // word widths
  localparam int PHASE_W = 24;
  localparam int FREQ_W = 24;
  localparam int RATIO_W = 24;
  localparam int MU_W = 16;
  localparam int Q_W = 8;
  localparam int PROD_W = 16;
  localparam int SUM_W = 28;
  localparam int POWER_W = 16;
  localparam int ENERGY_W = 22;
  localparam int PERIOD_W = 15;
  localparam int PATH_W = 13;
  // guards from 256 samples on are timed from the correlation's leading edge
  localparam int EDGE_G_LOG2_MIN = 8;
  localparam int ANGLE_W = 16;
  localparam int CORDIC_W = 30;
  localparam int CORDIC_STEPS = 14;
  localparam int CFO_IN_W = 16;
  localparam int SFO_IN_W = 24;
  localparam int OFFSET_W = 7;

  // search and lock
  localparam int CONFIRM_PERIODS = 3;
  // failure score limits of the lock monitor, hysteresis times 4 or, with frame or SP lock, 16
  localparam int SCORE_W = 8;
  localparam int SCORE_LIMIT_LOG2 = 2;
  localparam int SCORE_HELD_LOG2 = 4;
  // periods summed per decision, more for the shortest guards
  localparam int AVERAGE_LOG2 = SMALL_BUILD ? 3 : 0;
  localparam int AVERAGE_LONG_LOG2 = SMALL_BUILD ? 2 : 0;
  localparam int SHORT_GUARD_LOG2 = 4;
  localparam int AVERAGE_W = SUM_W + AVERAGE_LOG2;
  localparam int BLOCK_LOG2 = 6;
  localparam int AVG_SHIFT = 4;
  localparam int WARM_BLOCKS = 16;
  localparam int RELEARN_BLOCKS = SMALL_BUILD ? 64 : 512;

  // loop gains as right shifts
  localparam int CFO_KP_SHIFT = 2;
  localparam int CFO_KI_SHIFT = 2;
  localparam int SFO_KP_SHIFT = 2;
  localparam int SFO_KI_SHIFT = 2;

  // tuning defaults without a register
  localparam logic [7:0] GI_THRESHOLD_RESET = 8'd96;
  localparam logic [3:0] MOVE_MARGIN_RESET = 4'd2;

  // path reports that set the reference after a change of profile width; the eighth job is
  // the first whose time-interpolated pilots all come from symbols of the new carrier range
  localparam int SETTLE_REPORTS = 8;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } zk_sync_sum_t;

endpackage

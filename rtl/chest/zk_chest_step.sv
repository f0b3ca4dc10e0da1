module zk_chest_step
  import zk_pkg::*;
  import zk_chest_pkg::*;
#(
    parameter  bit SMALL      = zk_build_pkg::SMALL_BUILD,
    parameter  int SEGMENTS   = zk_build_pkg::SEGMENTS,
    localparam int DATA_DEPTH = SMALL ? DATA_DEPTH_SMALL : CARRIERS_MAX,
    localparam int COL_DEPTH  = SMALL ? COL_DEPTH_SMALL : COL_DEPTH_LARGE,
    localparam int DATA_AW    = $clog2(DATA_DEPTH),
    localparam int COL_AW     = $clog2(COL_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input zk_mode_e      i_mode,
    input zk_param_set_t i_param_sets[2],

    input  logic                    i_fd_valid,
    output logic                    o_fd_ready,
    input  zk_cplx_t                i_fd_data,
    input  zk_tag_t                 i_fd_tag,
    input  logic signed [EXP_W-1:0] i_fd_exp,

    // room downstream for one more token
    input logic i_credit,

    // profile engine, sampled when a symbol's first carrier is taken
    input  logic               i_profile_idle,
    input  logic               i_profile_capture,
    input  logic [SHIFT_W-1:0] i_shift,
    output logic               o_capture,
    output logic               o_capture_pruned,

    output logic           o_step,
    output zk_chest_step_t o_step_data,

    // data delay banks
    output logic [        3:0] o_data_we,
    output logic [        3:0] o_data_re,
    output logic [DATA_AW-1:0] o_data_waddr,
    output logic [DATA_AW-1:0] o_data_raddr,
    output logic [        1:0] o_data_rbank,

    // pilot column banks
    output logic        [       1:0] o_col_we,
    output logic                     o_col_re,
    output logic        [COL_AW-1:0] o_col_addr,
    output zk_chest_p_t              o_col_wdata,

    output logic [1:0] o_capture_mode_shift,
    output logic       o_in_valid,
    output logic       o_busy
);

  localparam int I_W = CARRIER_W + 1;
  localparam int J_W = COLUMN_W;
  localparam int SEG_IDX_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int DRAIN_W = $clog2(LAG);

  // band geometry in mode 1, shifted left by the mode
  localparam int SEG_COLUMNS_MODE1 = SEG_CARRIERS_MODE1 / 3;
  localparam zk_carrier_t BAND_LAST_MODE1 = CARRIER_W'(SEGMENTS_MAX * SEG_CARRIERS_MODE1);
  localparam zk_carrier_t CENTER_FIRST_MODE1 = CARRIER_W'(6 * SEG_CARRIERS_MODE1);
  localparam logic [J_W-1:0] CENTER_COLUMN_MODE1 = J_W'(6 * SEG_COLUMNS_MODE1);
  // the small build stores the center segment and the largest margin
  localparam int SMALL_MARGIN = 63;

  // floor(c / 3) as (c x 10923) >> 15, exact for every carrier index
  localparam int THIRD_RECIP = 10923;
  localparam int THIRD_SHIFT = 15;
  localparam int THIRD_W = 26;

  // column j is read in step 3 j + COL_READ_LAG, the phase-1 step of column j + 1
  localparam int COL_READ_LAG = 4;

  // rounding of the stored values
  localparam int DATA_SHIFT = 5;
  localparam int PILOT_SHIFT = 4;
  localparam int Y_MAX = (1 << (Y_W - 1)) - 1;
  localparam int P_MAX = (1 << (P_W - 1)) - 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP1,
    ST_PREP2,
    ST_RUN,
    ST_DRAIN
  } state_e;

  // segment checks
  function automatic logic in_build(input zk_segment_t segment);
    return 32'(segment) < unsigned'(SEGMENTS);
  endfunction

  function automatic logic in_band(input zk_segment_t segment);
    return 32'(segment) < unsigned'(SEGMENTS_MAX);
  endfunction

  function automatic logic covers(input zk_carrier_t carrier, input zk_carrier_t first,
                                  input zk_carrier_t last);
    return (carrier >= first) && (carrier <= last);
  endfunction

  // mode geometry, i_mode taken as a symbol's first carrier is accepted
  logic [1:0] start_mode_shift;
  logic [1:0] accept_mode_shift_r;
  logic [1:0] mode_shift_r;
  zk_carrier_t band_last;
  zk_carrier_t addr_base;
  logic [J_W-1:0] col_base;
  always_comb begin
    case (i_mode)
      MODE_1:  start_mode_shift = 2'd0;
      MODE_2:  start_mode_shift = 2'd1;
      MODE_3:  start_mode_shift = 2'd2;
      default: start_mode_shift = 2'd2;
    endcase
    band_last = BAND_LAST_MODE1 << accept_mode_shift_r;
    addr_base = SMALL ? (CENTER_FIRST_MODE1 << mode_shift_r) - CARRIER_W'(unsigned'(SMALL_MARGIN)) : '0;
    col_base  = SMALL ? (CENTER_COLUMN_MODE1 << mode_shift_r) - J_W'(unsigned'(SMALL_MARGIN / 3)) : '0;
  end
  assign o_capture_mode_shift = start_mode_shift;

  // input register
  logic in_valid_r;
  zk_cplx_t in_data_r;
  zk_tag_t in_tag_r;
  logic signed [EXP_W-1:0] in_exp_r;
  logic in_take;

  // The first carrier of a symbol waits while a job capture is in progress, so that a job
  // dropped at the end of its capture leaves the engine idle for the next start.
  logic start_hold;
  assign start_hold = i_fd_valid && i_fd_tag.symbol_start && i_profile_capture;
  assign o_fd_ready = i_rst_n && (!in_valid_r || in_take) && !start_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (o_fd_ready) begin
      in_valid_r <= i_fd_valid;
    end else if (in_take) begin
      in_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_fd_ready && i_fd_valid) begin
      in_data_r <= i_fd_data;
      in_tag_r  <= i_fd_tag;
      in_exp_r  <= i_fd_exp;
    end
  end

  // coherence of the arriving carrier
  zk_mod_e in_mod;
  logic in_coherent;
  assign in_mod = (in_tag_r.layer == LAYER_NULL) ? MOD_NONE :
      i_param_sets[in_tag_r.epoch[0]].layer[in_tag_r.layer].modulation;
  assign in_coherent = (in_mod == MOD_QPSK) || (in_mod == MOD_16QAM) || (in_mod == MOD_64QAM);

  // step control
  state_e state_r;
  logic [I_W-1:0] step_r;
  zk_carrier_t step_carrier;
  logic [1:0] phase_r;
  logic [J_W-1:0] column_r;
  logic [DRAIN_W-1:0] drain_r;
  logic [THIRD_W-1:0] third_r;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] fill_r;
  logic step;
  zk_carrier_t sym_first_r;
  zk_carrier_t sym_last_r;
  zk_carrier_t in_last_carrier;

  assign step_carrier = step_r[CARRIER_W-1:0];
  assign step = i_credit && (((state_r == ST_RUN) && in_valid_r) || (state_r == ST_DRAIN));
  assign in_take = ((state_r == ST_RUN) && step) ||
      ((state_r == ST_IDLE) && in_valid_r && !in_tag_r.symbol_start);
  assign in_last_carrier = (in_tag_r.carrier == '0) ? band_last :
      band_last - 1'b1 - in_tag_r.carrier;

  logic [J_W-1:0] first_column;
  logic [1:0] first_phase;
  assign first_column = J_W'(third_r >> THIRD_SHIFT);
  assign first_phase  = 2'(in_tag_r.carrier - CARRIER_W'(first_column) - {first_column, 1'b0});

  // symbol history, pilots by slot mod 8 and data symbols by slot mod 4
  logic signed [EXP_W-1:0] exp_h[SLOTS];
  logic impulse_h[SLOTS];
  zk_symbol_t symbol_h[4];
  zk_epoch_t epoch_h[4];
  logic frame_h[4];
  zk_frame_t frame_number_h[4];
  logic valid_h[4];
  zk_carrier_t first_h[SLOTS];
  zk_carrier_t last_h[SLOTS];
  logic coherent_h[SLOTS][SEGMENTS_MAX];
  zk_layer_e layer_h[4][SEGMENTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      slot_r  <= '0;
      fill_r  <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (in_valid_r && in_tag_r.symbol_start) state_r <= ST_PREP1;
        end
        ST_PREP1: state_r <= ST_PREP2;
        ST_PREP2: begin
          state_r <= ST_RUN;
          slot_r  <= slot_r + 1'b1;
          if (fill_r != SLOT_W'(unsigned'(SLOTS - 1))) fill_r <= fill_r + 1'b1;
        end
        ST_RUN: begin
          if (step && step_carrier == sym_last_r) state_r <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (step && drain_r == DRAIN_W'(unsigned'(LAG - 1))) state_r <= ST_IDLE;
        end
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  logic [SLOT_W-1:0] slot_new;
  assign slot_new = slot_r + 1'b1;

  // the divide by three of the first carrier takes the two prepare clocks
  always_ff @(posedge i_clk) begin
    if (state_r == ST_PREP1) begin
      third_r <= THIRD_W'(in_tag_r.carrier) * THIRD_W'(unsigned'(THIRD_RECIP));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r      <= '0;
      phase_r     <= '0;
      column_r    <= '0;
      drain_r     <= '0;
      sym_first_r <= '0;
      sym_last_r  <= '0;
    end else if (state_r == ST_PREP2) begin
      step_r      <= I_W'(in_tag_r.carrier);
      phase_r     <= first_phase;
      column_r    <= first_column;
      drain_r     <= '0;
      sym_first_r <= in_tag_r.carrier;
      sym_last_r  <= in_last_carrier;
    end else if (step) begin
      step_r  <= step_r + 1'b1;
      phase_r <= (phase_r == 2'd2) ? 2'd0 : phase_r + 1'b1;
      if (phase_r == 2'd2) column_r <= column_r + 1'b1;
      if (state_r == ST_DRAIN) drain_r <= drain_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_PREP2) exp_h[slot_new] <= in_exp_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      impulse_h      <= '{default: '0};
      symbol_h       <= '{default: '0};
      epoch_h        <= '{default: '0};
      frame_h        <= '{default: '0};
      frame_number_h <= '{default: '0};
      valid_h        <= '{default: '0};
      first_h        <= '{default: '0};
      last_h         <= '{default: '0};
    end else if (state_r == ST_PREP2) begin
      impulse_h[slot_new]           <= in_tag_r.impulse;
      symbol_h[slot_new[1:0]]       <= in_tag_r.symbol;
      epoch_h[slot_new[1:0]]        <= in_tag_r.epoch;
      frame_h[slot_new[1:0]]        <= in_tag_r.frame_start;
      frame_number_h[slot_new[1:0]] <= in_tag_r.frame;
      valid_h[slot_new[1:0]]        <= in_tag_r.valid;
      first_h[slot_new]             <= in_tag_r.carrier;
      last_h[slot_new]              <= in_last_carrier;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layer_h <= '{default: LAYER_NULL};
    end else if (step && state_r == ST_RUN && in_build(in_tag_r.segment)) begin
      layer_h[slot_r[1:0]][SEG_IDX_W'(in_tag_r.segment)] <= in_tag_r.layer;
    end
  end

  // segments whose pilots each slot stored, none before the reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coherent_h <= '{default: '0};
    end else if (step && state_r == ST_RUN && in_band(in_tag_r.segment)) begin
      coherent_h[slot_r][in_tag_r.segment] <= in_coherent;
    end
  end

  // Filter shift and profile capture are decided as the first carrier is taken. Whether the
  // job's columns are present is known only as they are read, so the profile engine drops a
  // job whose segments it finds partly present.
  logic accept_start;
  logic [1:0] slot_accept_d;
  logic accept_d_valid;
  logic accept_capture_r;
  logic [SHIFT_W-1:0] accept_shift_r;
  logic run_capture_r;
  logic [SHIFT_W-1:0] run_shift_r;

  assign accept_start = o_fd_ready && i_fd_valid && i_fd_tag.symbol_start;
  assign slot_accept_d = slot_r[1:0] - 2'd2;
  assign accept_d_valid = valid_h[slot_accept_d] && (fill_r >= SLOT_W'(unsigned'(6)));

  assign o_capture = accept_start && i_profile_idle && accept_d_valid;
  assign o_capture_pruned = (i_fd_tag.carrier != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_capture_r    <= 1'b0;
      accept_shift_r      <= '0;
      accept_mode_shift_r <= '0;
      run_capture_r       <= 1'b0;
      run_shift_r         <= '0;
      mode_shift_r        <= '0;
    end else begin
      if (accept_start) begin
        accept_capture_r    <= o_capture;
        accept_shift_r      <= i_shift;
        accept_mode_shift_r <= start_mode_shift;
      end
      if (state_r == ST_PREP2) begin
        run_capture_r <= accept_capture_r;
        run_shift_r   <= accept_shift_r;
        mode_shift_r  <= accept_mode_shift_r;
      end
    end
  end

  // carriers of the newest symbol seen LAG steps back
  logic [LAG-1:0] seen_r;
  zk_segment_t seen_segment_r[LAG];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      seen_segment_r <= '{default: '0};
    end else if (step) begin
      seen_r <= {seen_r[LAG-2:0], (state_r == ST_RUN)};
      seen_segment_r[0] <= in_tag_r.segment;
      for (int pos = 1; pos < LAG; pos++) seen_segment_r[pos] <= seen_segment_r[pos-1];
    end
  end

  // step decode
  logic [SLOT_W-1:0] slot_d;
  logic have_d;
  logic signed [I_W:0] out_carrier;
  logic signed [I_W:0] range_first;
  logic signed [I_W:0] range_last;
  logic out_in_range;
  logic pilot_write;
  logic [J_W-1:0] read_column;
  logic [1:0] col_age;
  logic [SLOT_W-1:0] slot_last;
  logic [SLOT_W-1:0] slot_prev;
  zk_segment_t out_segment;
  zk_chest_step_t step_nxt;

  assign slot_d = slot_r - SLOT_W'(unsigned'(3));
  assign have_d = fill_r >= SLOT_W'(unsigned'(4));
  assign out_carrier = $signed({1'b0, step_r}) - (I_W + 1)'(LAG);
  assign out_segment = seen_segment_r[LAG-1];
  assign range_first = $signed({2'b0, first_h[slot_d]});
  assign range_last = $signed({2'b0, last_h[slot_d]});
  assign out_in_range = have_d && seen_r[LAG-1] && (out_carrier >= range_first) &&
      (out_carrier <= range_last);
  assign pilot_write = (state_r == ST_RUN) && in_coherent && (phase_r == 2'd0) &&
      (column_r[1:0] == in_tag_r.symbol[1:0]) &&
      ((in_tag_r.kind == KIND_SP) || (in_tag_r.kind == KIND_CP));

  assign read_column = column_r - 1'b1;
  assign col_age = symbol_h[slot_r[1:0]][1:0] - read_column[1:0];
  assign slot_last = slot_r - SLOT_W'(col_age);
  assign slot_prev = slot_last - SLOT_W'(unsigned'(4));

  // pilots kept for the column being read, carrier 3 j and the column before it
  zk_carrier_t col_carrier;
  zk_segment_t col_segment;
  zk_segment_t col_prev_segment;
  logic col_in_range;
  logic kept_last;
  logic kept_prev;
  logic left_last;
  logic left_prev;
  assign col_carrier = step_carrier - CARRIER_W'(unsigned'(COL_READ_LAG));
  assign col_segment = seen_segment_r[COL_READ_LAG-1];
  assign col_prev_segment = seen_segment_r[COL_READ_LAG+2];
  assign col_in_range = seen_r[COL_READ_LAG-1];
  assign kept_last = in_band(
      col_segment
  ) && coherent_h[slot_last][col_segment] && covers(
      col_carrier, first_h[slot_last], last_h[slot_last]
  );
  assign kept_prev = in_band(
      col_segment
  ) && coherent_h[slot_prev][col_segment] && covers(
      col_carrier, first_h[slot_prev], last_h[slot_prev]
  );

  // A pilot that was never stored (its symbol was outside the range or not coherent there, as
  // before the first parameter set or after a change to DQPSK) is left out like an impulse
  // pilot, so the column holds the other one. A column with neither pilot stored is absent.
  // Otherwise the stale RAM word would reach the estimate.
  always_comb begin
    left_last = impulse_h[slot_last];
    left_prev = impulse_h[slot_prev];
    if (!kept_last && kept_prev) begin
      left_last = 1'b1;
      left_prev = 1'b0;
    end else if (kept_last && !kept_prev) begin
      left_last = 1'b0;
      left_prev = 1'b1;
    end
  end

  // stored values, rounded half up by 2^shift and saturated to -(limit + 1) to limit
  function automatic logic signed [FD_W:0] round_saturate(input logic signed [FD_W-1:0] value,
                                                          input int shift, input int limit);
    logic signed [FD_W:0] shifted;
    logic signed [FD_W:0] result;
    shifted = ((FD_W + 1)'(value) + (FD_W + 1)'(1 << (shift - 1))) >>> shift;
    if (shifted > (FD_W + 1)'(limit)) result = (FD_W + 1)'(limit);
    else if (shifted < -(FD_W + 1)'(limit + 1)) result = -(FD_W + 1)'(limit + 1);
    else result = shifted;
    return result;
  endfunction

  always_comb begin
    step_nxt = '0;
    step_nxt.has_in = (state_r == ST_RUN);
    step_nxt.in_last = (state_r == ST_RUN) && (step_carrier == sym_last_r);
    step_nxt.in_data = (in_tag_r.kind == KIND_DATA);
    step_nxt.in_pilot = pilot_write;
    step_nxt.mode_shift = mode_shift_r;
    step_nxt.in_segment = in_tag_r.segment;
    step_nxt.in_y.re = Y_W'(round_saturate(in_data_r.re, DATA_SHIFT, Y_MAX));
    step_nxt.in_y.im = Y_W'(round_saturate(in_data_r.im, DATA_SHIFT, Y_MAX));
    step_nxt.in_impulse = impulse_h[slot_r];
    step_nxt.in_exp = exp_h[slot_r];
    step_nxt.col.first = (state_r == ST_RUN) && (step_carrier == sym_first_r);
    step_nxt.col.has_col = (phase_r == 2'd1);
    step_nxt.col.present = (phase_r == 2'd1) && col_in_range && (kept_last || kept_prev);
    step_nxt.col.segment_first = (col_segment != col_prev_segment);
    step_nxt.col.age = col_age;
    step_nxt.col.bank_last = slot_last[2];
    step_nxt.col.shift_last = (EXP_W + 1)'(exp_h[slot_last]) - (EXP_W + 1)'(exp_h[slot_d]);
    step_nxt.col.shift_prev = (EXP_W + 1)'(exp_h[slot_prev]) - (EXP_W + 1)'(exp_h[slot_d]);
    step_nxt.col.impulse_last = left_last;
    step_nxt.col.impulse_prev = left_prev;
    step_nxt.col.out_phase = (phase_r == 2'd0) ? 2'd2 : phase_r - 1'b1;
    step_nxt.col.shift = run_shift_r;
    step_nxt.col.capture = run_capture_r;
    step_nxt.col.column = read_column;
    step_nxt.has_out = out_in_range;
    step_nxt.out_segment = out_segment;
    step_nxt.out_layer = in_build(out_segment) ? layer_h[slot_d[1:0]][SEG_IDX_W'(out_segment)] :
        LAYER_NULL;
    // a segment leaves whole only when both d and the newest symbol cover the band
    step_nxt.out_whole = ((first_h[slot_d] == '0) && (first_h[slot_r] == '0)) ||
        (out_segment == '0);
    step_nxt.out_valid = valid_h[slot_d[1:0]] && (fill_r == SLOT_W'(unsigned'(SLOTS - 1)));
    step_nxt.out_impulse = impulse_h[slot_d];
    step_nxt.out_frame = frame_h[slot_d[1:0]];
    step_nxt.out_frame_number = frame_number_h[slot_d[1:0]];
    step_nxt.out_symbol = symbol_h[slot_d[1:0]];
    step_nxt.out_epoch = epoch_h[slot_d[1:0]];
    step_nxt.out_exp = exp_h[slot_d];
  end

  assign o_step = step;
  assign o_step_data = step_nxt;

  // data delay addressing, write bank m and read bank d
  // the small build keeps only the offset bits below its depth
  /* verilator lint_off UNUSEDSIGNAL */
  zk_carrier_t write_offset;
  zk_carrier_t read_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  assign write_offset = step_carrier - addr_base;
  assign read_offset  = unsigned'(out_carrier[CARRIER_W-1:0]) - addr_base;
  assign o_data_waddr = write_offset[DATA_AW-1:0];
  assign o_data_raddr = read_offset[DATA_AW-1:0];
  assign o_data_rbank = slot_d[1:0];

  for (genvar bank = 0; bank < 4; bank++) begin : g_data
    assign o_data_we[bank] = step && (state_r == ST_RUN) && (slot_r[1:0] == 2'(unsigned'(bank)));
    assign o_data_re[bank] = step && out_in_range && (slot_d[1:0] == 2'(unsigned'(bank)));
  end

  // pilot columns, bank by bit 2 of the symbol slot
  assign o_col_addr = COL_AW'(pilot_write ? column_r - col_base : read_column - col_base);
  assign o_col_wdata.re = P_W'(round_saturate(in_data_r.re, PILOT_SHIFT, P_MAX));
  assign o_col_wdata.im = P_W'(round_saturate(in_data_r.im, PILOT_SHIFT, P_MAX));
  assign o_col_re = step && step_nxt.col.present;
  for (genvar bank = 0; bank < 2; bank++) begin : g_column
    assign o_col_we[bank] = step && pilot_write && (slot_r[2] == 1'(unsigned'(bank)));
  end

  assign o_in_valid = in_valid_r;
  assign o_busy = (state_r != ST_IDLE);

`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fd_valid && !o_fd_ready) |=> (i_fd_valid && $stable(
      i_fd_data
  ) && $stable(
      i_fd_tag
  ) && $stable(
      i_fd_exp
  )));
  a_carrier_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && state_r == ST_RUN |-> in_tag_r.carrier == step_carrier);
  a_start_only_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && state_r == ST_RUN |-> in_tag_r.symbol_start == (step_carrier == sym_first_r));
  a_sp_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && state_r == ST_RUN && in_tag_r.kind == KIND_SP |-> pilot_write);
  a_bank_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|o_col_we && o_col_re));
  a_data_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_data_we & o_data_re) == '0);
`endif

endmodule

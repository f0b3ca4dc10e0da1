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
    output logic [       1:0] o_col_we,
    output logic              o_col_re,
    output logic [COL_AW-1:0] o_col_addr,
    output logic [ 2*P_W-1:0] o_col_wdata,

    output logic [1:0] o_capture_mode_shift,
    output logic       o_in_valid,
    output logic       o_busy
);

  localparam int I_W = 14;
  localparam int J_W = COLUMN_W;
  localparam int SEG_IDX_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP1,
    ST_PREP2,
    ST_RUN,
    ST_DRAIN
  } state_e;

  // mode geometry, i_mode taken as a symbol's first carrier is accepted
  logic [1:0] start_mode_shift;
  logic [1:0] accept_mode_shift_r;
  logic [1:0] mode_shift_r;
  logic [12:0] band_last;
  logic [12:0] addr_base;
  logic [J_W-1:0] col_base;
  always_comb begin
    case (i_mode)
      MODE_1:  start_mode_shift = 2'd0;
      MODE_2:  start_mode_shift = 2'd1;
      MODE_3:  start_mode_shift = 2'd2;
      default: start_mode_shift = 2'd2;
    endcase
    band_last = 13'd1404 << accept_mode_shift_r;
    // six segments of 108 << mode, less the largest margin
    addr_base = SMALL ? (13'd648 << mode_shift_r) - 13'd63 : '0;
    col_base  = SMALL ? (12'd216 << mode_shift_r) - 12'd21 : '0;
  end
  assign o_capture_mode_shift = start_mode_shift;

  // input register
  logic in_valid_r;
  zk_cplx_t in_data_r;
  zk_tag_t in_tag_r;
  logic signed [EXP_W-1:0] in_exp_r;
  logic in_take;

  assign o_fd_ready = i_rst_n && (!in_valid_r || in_take);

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
  logic [1:0] phase_r;
  logic [J_W-1:0] column_r;
  logic [4:0] drain_r;
  logic [25:0] third_r;
  logic [2:0] slot_r;
  logic [2:0] fill_r;
  logic step;
  logic [12:0] sym_first_r;
  logic [12:0] sym_last_r;
  logic [12:0] in_last_carrier;

  assign step = i_credit && (((state_r == ST_RUN) && in_valid_r) || (state_r == ST_DRAIN));
  assign in_take = ((state_r == ST_RUN) && step) ||
      ((state_r == ST_IDLE) && in_valid_r && !in_tag_r.symbol_start);
  assign in_last_carrier = (in_tag_r.carrier == '0) ? band_last :
      band_last - 13'd1 - in_tag_r.carrier;

  logic [J_W-1:0] first_column;
  logic [1:0] first_phase;
  assign first_column = J_W'(third_r >> 15);
  assign first_phase  = 2'(in_tag_r.carrier - 13'(first_column) - {first_column, 1'b0});

  // symbol history, pilots by slot mod 8 and data symbols by slot mod 4
  logic signed [EXP_W-1:0] exp_h[8];
  logic impulse_h[8];
  zk_symbol_t symbol_h[4];
  zk_epoch_t epoch_h[4];
  logic frame_h[4];
  zk_frame_t frame_number_h[4];
  logic valid_h[4];
  logic [12:0] first_h[8];
  logic [12:0] last_h[8];
  logic coherent_h[8][SEGMENTS_MAX];
  logic stored_h[8];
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
          if (fill_r != 3'd7) fill_r <= fill_r + 1'b1;
        end
        ST_RUN: begin
          if (step && step_r[12:0] == sym_last_r) state_r <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (step && drain_r == 5'(unsigned'(LAG - 1))) state_r <= ST_IDLE;
        end
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  logic [2:0] slot_new;
  assign slot_new = slot_r + 1'b1;

  // the divide by three of the first carrier takes the two prepare clocks
  always_ff @(posedge i_clk) begin
    if (state_r == ST_PREP1) third_r <= 26'(in_tag_r.carrier) * 26'd10923;
    if (state_r == ST_PREP2) begin
      step_r <= I_W'(in_tag_r.carrier);
      phase_r <= first_phase;
      column_r <= first_column;
      drain_r <= '0;
      sym_first_r <= in_tag_r.carrier;
      sym_last_r <= in_last_carrier;
      exp_h[slot_new] <= in_exp_r;
      impulse_h[slot_new] <= in_tag_r.impulse;
      symbol_h[slot_new[1:0]] <= in_tag_r.symbol;
      epoch_h[slot_new[1:0]] <= in_tag_r.epoch;
      frame_h[slot_new[1:0]] <= in_tag_r.frame_start;
      frame_number_h[slot_new[1:0]] <= in_tag_r.frame;
      valid_h[slot_new[1:0]] <= in_tag_r.valid;
      first_h[slot_new] <= in_tag_r.carrier;
      last_h[slot_new] <= in_last_carrier;
    end else if (step) begin
      step_r  <= step_r + 1'b1;
      phase_r <= (phase_r == 2'd2) ? 2'd0 : phase_r + 1'b1;
      if (phase_r == 2'd2) column_r <= column_r + 1'b1;
      if (state_r == ST_DRAIN) drain_r <= drain_r + 1'b1;
    end
    if (step && state_r == ST_RUN && 32'(in_tag_r.segment) < unsigned'(SEGMENTS)) begin
      layer_h[slot_r[1:0]][SEG_IDX_W'(in_tag_r.segment)] <= in_tag_r.layer;
    end
  end

  // segments whose pilots each slot stored, none before the reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coherent_h <= '{default: '0};
    end else if (step && state_r == ST_RUN && 32'(in_tag_r.segment) < unsigned'(SEGMENTS_MAX)) begin
      coherent_h[slot_r][in_tag_r.segment] <= in_coherent;
    end
  end

  // filter shift and profile capture, decided as the first carrier is taken
  logic accept_start;
  logic [1:0] slot_accept_d;
  logic accept_d_valid;
  logic accept_capture_r;
  logic [SHIFT_W-1:0] accept_shift_r;
  logic run_capture_r;
  logic [SHIFT_W-1:0] run_shift_r;

  assign accept_start   = o_fd_ready && i_fd_valid && i_fd_tag.symbol_start;
  assign slot_accept_d  = slot_r[1:0] - 2'd2;
  assign accept_d_valid = valid_h[slot_accept_d] && (fill_r >= 3'd6);

  // A job is taken only when the three symbols before the arriving one stored pilots over its
  // whole range. Otherwise columns with neither pilot stored are absent from the job, and the
  // gaps alias into false paths (about 512 samples after acquisition), which move the window.
  logic accept_stored;
  always_comb begin
    accept_stored = 1'b1;
    for (int back = 0; back < 3; back++) begin
      if (!stored_h[slot_r-3'(unsigned'(back))] ||
          (first_h[slot_r-3'(unsigned'(back))] > i_fd_tag.carrier)) begin
        accept_stored = 1'b0;
      end
    end
  end
  assign o_capture = accept_start && i_profile_idle && accept_d_valid && accept_stored;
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
  logic [3:0] coherent_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      coherent_r <= '0;
    end else if (step) begin
      seen_r <= {seen_r[LAG-2:0], (state_r == ST_RUN)};
      coherent_r <= {coherent_r[2:0], (state_r == ST_RUN) && in_coherent};
    end
  end
  always_ff @(posedge i_clk) begin
    if (step) begin
      seen_segment_r[0] <= in_tag_r.segment;
      for (int pos = 1; pos < LAG; pos++) seen_segment_r[pos] <= seen_segment_r[pos-1];
    end
  end

  // step decode
  logic [2:0] slot_d;
  logic have_d;
  logic signed [I_W:0] out_carrier;
  logic signed [I_W:0] range_first;
  logic signed [I_W:0] range_last;
  logic out_in_range;
  logic pilot_write;
  logic [J_W-1:0] read_column;
  logic [1:0] col_age;
  logic [2:0] slot_last;
  logic [2:0] slot_prev;
  zk_segment_t out_segment;
  zk_chest_step_t step_nxt;

  assign slot_d = slot_r - 3'd3;
  assign have_d = fill_r >= 3'd4;
  assign out_carrier = $signed({1'b0, step_r}) - (I_W + 1)'(LAG);
  assign out_segment = seen_segment_r[LAG-1];
  assign range_first = $signed({2'b0, first_h[slot_d]});
  assign range_last = $signed({2'b0, last_h[slot_d]});
  assign out_in_range = have_d && seen_r[LAG-1] && (out_carrier >= range_first) &&
      (out_carrier <= range_last);
  assign pilot_write = (state_r == ST_RUN) && in_coherent && (phase_r == 2'd0) &&
      (column_r[1:0] == in_tag_r.symbol[1:0]) &&
      ((in_tag_r.kind == KIND_SP) || (in_tag_r.kind == KIND_CP));

  // slots that stored any pilot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_h <= '{default: '0};
    end else if (state_r == ST_PREP2) begin
      stored_h[slot_new] <= 1'b0;
    end else if (step && pilot_write) begin
      stored_h[slot_r] <= 1'b1;
    end
  end
  assign read_column = column_r - 1'b1;
  assign col_age = symbol_h[slot_r[1:0]][1:0] - read_column[1:0];
  assign slot_last = slot_r - 3'(col_age);
  assign slot_prev = slot_last - 3'd4;

  // pilots kept for the column being read, carrier 3 j four steps back
  logic [12:0] col_carrier;
  zk_segment_t col_segment;
  logic kept_last;
  logic kept_prev;
  logic left_last;
  logic left_prev;
  assign col_carrier = step_r[12:0] - 13'd4;
  assign col_segment = seen_segment_r[3];
  assign kept_last = (32'(col_segment) < unsigned'(SEGMENTS_MAX)) &&
      coherent_h[slot_last][col_segment] && (col_carrier >= first_h[slot_last]) &&
      (col_carrier <= last_h[slot_last]);
  assign kept_prev = (32'(col_segment) < unsigned'(SEGMENTS_MAX)) &&
      coherent_h[slot_prev][col_segment] && (col_carrier >= first_h[slot_prev]) &&
      (col_carrier <= last_h[slot_prev]);

  // A pilot that was never stored (its symbol was outside the range or not coherent there, as
  // before the first parameter set) is left out like an impulse pilot, and a column with neither
  // pilot stored is absent. Otherwise the stale RAM word would reach the estimate.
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

  function automatic logic signed [Y_W-1:0] round_data(input logic signed [FD_W-1:0] value);
    logic signed [FD_W:0] shifted;
    shifted = (17'(value) + 17'sd16) >>> 5;
    if (shifted > 17'sd1023) return Y_W'(1023);
    if (shifted < -17'sd1024) return Y_W'(-1024);
    return Y_W'(shifted);
  endfunction

  function automatic logic signed [P_W-1:0] round_pilot(input logic signed [FD_W-1:0] value);
    logic signed [FD_W:0] shifted;
    shifted = (17'(value) + 17'sd8) >>> 4;
    if (shifted > 17'sd2047) return P_W'(2047);
    if (shifted < -17'sd2048) return P_W'(-2048);
    return P_W'(shifted);
  endfunction

  always_comb begin
    step_nxt = '0;
    step_nxt.has_in = (state_r == ST_RUN);
    step_nxt.in_last = (state_r == ST_RUN) && (step_r[12:0] == sym_last_r);
    step_nxt.in_data = (in_tag_r.kind == KIND_DATA);
    step_nxt.in_pilot = pilot_write;
    step_nxt.mode_shift = mode_shift_r;
    step_nxt.in_segment = in_tag_r.segment;
    step_nxt.in_y.re = round_data(in_data_r.re);
    step_nxt.in_y.im = round_data(in_data_r.im);
    step_nxt.in_impulse = impulse_h[slot_r];
    step_nxt.in_exp = exp_h[slot_r];
    step_nxt.col.first = (state_r == ST_RUN) && (step_r[12:0] == sym_first_r);
    step_nxt.col.has_col = (phase_r == 2'd1);
    step_nxt.col.present = (phase_r == 2'd1) && coherent_r[3] && (kept_last || kept_prev);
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
    step_nxt.out_layer = (32'(out_segment) < unsigned'(SEGMENTS)) ?
        layer_h[slot_d[1:0]][SEG_IDX_W'(out_segment)] : LAYER_NULL;
    // a segment leaves whole only when both d and the newest symbol cover the band
    step_nxt.out_whole = ((first_h[slot_d] == '0) && (first_h[slot_r] == '0)) ||
        (out_segment == '0);
    step_nxt.out_valid = valid_h[slot_d[1:0]] && (fill_r == 3'd7);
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
  logic [12:0] write_offset;
  logic [12:0] read_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  assign write_offset = step_r[12:0] - addr_base;
  assign read_offset  = unsigned'(out_carrier[12:0]) - addr_base;
  assign o_data_waddr = write_offset[DATA_AW-1:0];
  assign o_data_raddr = read_offset[DATA_AW-1:0];
  assign o_data_rbank = slot_d[1:0];

  for (genvar bank = 0; bank < 4; bank++) begin : g_data
    assign o_data_we[bank] = step && (state_r == ST_RUN) && (slot_r[1:0] == 2'(unsigned'(bank)));
    assign o_data_re[bank] = step && out_in_range && (slot_d[1:0] == 2'(unsigned'(bank)));
  end

  // pilot columns, bank by bit 2 of the symbol slot
  assign o_col_addr = COL_AW'(pilot_write ? column_r - col_base : read_column - col_base);
  assign o_col_wdata = {round_pilot(in_data_r.re), round_pilot(in_data_r.im)};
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
      step && state_r == ST_RUN |-> in_tag_r.carrier == step_r[12:0]);
  a_start_only_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && state_r == ST_RUN |-> in_tag_r.symbol_start == (step_r[12:0] == sym_first_r));
  a_sp_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step && state_r == ST_RUN && in_tag_r.kind == KIND_SP |-> pilot_write);
  a_bank_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|o_col_we && o_col_re));
  a_data_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_data_we & o_data_re) == '0);
`endif

endmodule

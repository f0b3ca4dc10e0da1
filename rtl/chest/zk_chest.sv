module zk_chest
  import zk_pkg::*;
  import zk_chest_pkg::*;
  import zk_chest_rom_pkg::*;
#(
    parameter  bit SMALL      = zk_build_pkg::SMALL_BUILD,
    parameter  int SEGMENTS   = zk_build_pkg::SEGMENTS,
    localparam int DATA_DEPTH = SMALL ? 558 : CARRIERS_MAX,
    localparam int COL_DEPTH  = SMALL ? 186 : 1873,
    localparam int DATA_AW    = $clog2(DATA_DEPTH),
    localparam int COL_AW     = $clog2(COL_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    input zk_mode_e      i_mode,
    input zk_param_set_t i_param_sets[2],

    // carriers from zk_pilot
    input  logic                    i_fd_valid,
    output logic                    o_fd_ready,
    input  zk_cplx_t                i_fd_data,
    input  zk_tag_t                 i_fd_tag,
    input  logic signed [EXP_W-1:0] i_fd_exp,

    // cells to zk_fdi
    output logic     o_cell_valid,
    input  logic     i_cell_ready,
    output zk_cell_t o_cell_data,
    output zk_tag_t  o_cell_tag,

    output logic [15:0] o_mer[LAYERS_MAX],

    // delay profile, idle until path selection is built
    // these inputs are wired for the profile IFFT and have no reader yet
    /* verilator lint_off UNUSEDSIGNAL */
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
    input  logic [15:0] i_path_threshold,
    input  logic        i_job_ready,
    input  logic        i_prof_valid,
    input  zk_cplx_t    i_prof_data,
    input  logic [ 7:0] i_prof_exp,
    input  logic        i_prof_last,
`pragma diagnostic pop
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        o_job_valid,
    output zk_cplx_t    o_job_data,
    output logic        o_prof_ready,
    output logic        o_path_valid,
    output logic [12:0] o_first_path,
    output logic [12:0] o_last_path,

    output logic o_busy
);

  localparam int I_W = 14;
  localparam int J_W = 12;
  localparam int SEG_IDX_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int WORD_W = 1 + 2 * Y_W;
  localparam int STAGES = 5;
  localparam int EQ_STAGES = 15;
  localparam int INFLIGHT_W = 6;
  localparam int FIFO_AW = $clog2(FIFO_DEPTH);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREP1,
    ST_PREP2,
    ST_RUN,
    ST_DRAIN
  } state_e;

  // one step of the pipeline
  typedef struct packed {
    logic                    first;
    logic                    has_in;
    logic                    in_last;
    logic                    in_data;
    zk_segment_t             in_segment;
    zk_chest_y_t             in_y;
    logic                    in_impulse;
    logic signed [EXP_W-1:0] in_exp;
    logic                    has_col;
    logic                    col_present;
    logic [1:0]              col_age;
    logic                    col_bank_last;
    logic signed [EXP_W:0]   col_shift_last;
    logic signed [EXP_W:0]   col_shift_prev;
    logic                    col_impulse_last;
    logic                    col_impulse_prev;
    logic                    has_out;
    logic [1:0]              out_phase;
    zk_segment_t             out_segment;
    zk_layer_e               out_layer;
    logic                    out_whole;
    logic                    out_valid;
    logic                    out_impulse;
    logic                    out_frame;
    zk_symbol_t              out_symbol;
    zk_epoch_t               out_epoch;
    logic signed [EXP_W-1:0] out_exp;
  } step_t;

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // mode geometry
  logic [12:0] band_last;
  logic [12:0] addr_base;
  logic [J_W-1:0] col_base;
  logic [1:0] mode_shift;
  always_comb begin
    case (i_mode)
      MODE_1: begin
        band_last  = 13'd1404;
        mode_shift = 2'd0;
      end
      MODE_2: begin
        band_last  = 13'd2808;
        mode_shift = 2'd1;
      end
      MODE_3: begin
        band_last  = 13'd5616;
        mode_shift = 2'd2;
      end
      default: begin
        band_last  = 13'd5616;
        mode_shift = 2'd2;
      end
    endcase
    // six segments of 108 << mode, less the largest margin
    addr_base = SMALL ? (13'd648 << mode_shift) - 13'd63 : '0;
    col_base  = SMALL ? (12'd216 << mode_shift) - 12'd21 : '0;
  end

  // input register
  logic in_valid_r;
  zk_cplx_t in_data_r;
  zk_tag_t in_tag_r;
  logic signed [EXP_W-1:0] in_exp_r;
  logic in_take;

  assign o_fd_ready = dp_rst_n && (!in_valid_r || in_take);

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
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
  logic [INFLIGHT_W-1:0] inflight_r;
  logic [FIFO_AW:0] fifo_count_r;
  logic credit;
  logic step;
  logic [12:0] sym_first_r;
  logic [12:0] sym_last_r;

  assign credit = (32'(fifo_count_r) + 32'(inflight_r)) < unsigned'(FIFO_DEPTH);
  assign step = credit && (((state_r == ST_RUN) && in_valid_r) || (state_r == ST_DRAIN));
  assign in_take = ((state_r == ST_RUN) && step) ||
      ((state_r == ST_IDLE) && in_valid_r && !in_tag_r.symbol_start);

  logic [J_W-1:0] first_column;
  logic [1:0] first_phase;
  assign first_column = J_W'(third_r >> 15);
  assign first_phase = 2'(in_tag_r.carrier - 13'(first_column) - {first_column, 1'b0});

  // symbol history, pilots by slot mod 8 and data symbols by slot mod 4
  logic signed [EXP_W-1:0] exp_h[8];
  logic impulse_h[8];
  zk_symbol_t symbol_h[4];
  zk_epoch_t epoch_h[4];
  logic frame_h[4];
  logic valid_h[4];
  logic [12:0] first_h[4];
  logic [12:0] last_h[4];
  zk_layer_e layer_h[4][SEGMENTS];

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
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
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  logic [2:0] slot_new;
  assign slot_new = slot_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_PREP1) third_r <= 26'(in_tag_r.carrier) * 26'd10923;
    if (state_r == ST_PREP2) begin
      step_r <= I_W'(in_tag_r.carrier);
      phase_r <= first_phase;
      column_r <= first_column;
      drain_r <= '0;
      sym_first_r <= in_tag_r.carrier;
      sym_last_r <= (in_tag_r.carrier == '0) ? band_last : band_last - 13'd1 - in_tag_r.carrier;
      exp_h[slot_new] <= in_exp_r;
      impulse_h[slot_new] <= in_tag_r.impulse;
      symbol_h[slot_new[1:0]] <= in_tag_r.symbol;
      epoch_h[slot_new[1:0]] <= in_tag_r.epoch;
      frame_h[slot_new[1:0]] <= in_tag_r.frame_start;
      valid_h[slot_new[1:0]] <= in_tag_r.valid;
      first_h[slot_new[1:0]] <= in_tag_r.carrier;
      last_h[slot_new[1:0]] <= (in_tag_r.carrier == '0) ? band_last :
          band_last - 13'd1 - in_tag_r.carrier;
    end else if (step) begin
      step_r <= step_r + 1'b1;
      phase_r <= (phase_r == 2'd2) ? 2'd0 : phase_r + 1'b1;
      if (phase_r == 2'd2) column_r <= column_r + 1'b1;
      if (state_r == ST_DRAIN) drain_r <= drain_r + 1'b1;
    end
    if (step && state_r == ST_RUN && 32'(in_tag_r.segment) < unsigned'(SEGMENTS)) begin
      layer_h[slot_r[1:0]][SEG_IDX_W'(in_tag_r.segment)] <= in_tag_r.layer;
    end
  end

  // carriers of the newest symbol seen LAG steps back
  logic [LAG-1:0] seen_r;
  zk_segment_t seen_segment_r[LAG];
  logic [3:0] coherent_r;
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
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
  logic [1:0] out_phase;
  logic out_in_range;
  logic pilot_write;
  logic [J_W-1:0] read_column;
  logic [1:0] col_age;
  logic [2:0] slot_last;
  logic [2:0] slot_prev;
  zk_segment_t out_segment;
  step_t step_nxt;

  assign slot_d = slot_r - 3'd3;
  assign have_d = fill_r >= 3'd4;
  assign out_carrier = $signed({1'b0, step_r}) - (I_W + 1)'(LAG);
  assign out_phase = (phase_r == 2'd0) ? 2'd2 : phase_r - 1'b1;
  assign out_segment = seen_segment_r[LAG-1];
  assign out_in_range = have_d && seen_r[LAG-1] && (out_carrier >= $signed({2'b0, first_h[slot_d[1:0]]}))
      && (out_carrier <= $signed({2'b0, last_h[slot_d[1:0]]}));
  assign pilot_write = (state_r == ST_RUN) && in_coherent && (phase_r == 2'd0) &&
      (column_r[1:0] == in_tag_r.symbol[1:0]) &&
      ((in_tag_r.kind == KIND_SP) || (in_tag_r.kind == KIND_CP));
  assign read_column = column_r - 1'b1;
  assign col_age = symbol_h[slot_r[1:0]][1:0] - read_column[1:0];
  assign slot_last = slot_r - 3'(col_age);
  assign slot_prev = slot_last - 3'd4;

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
    step_nxt.first = (state_r == ST_RUN) && (step_r[12:0] == sym_first_r);
    step_nxt.has_in = (state_r == ST_RUN);
    step_nxt.in_last = (state_r == ST_RUN) && (step_r[12:0] == sym_last_r);
    step_nxt.in_data = (in_tag_r.kind == KIND_DATA);
    step_nxt.in_segment = in_tag_r.segment;
    step_nxt.in_y.re = round_data(in_data_r.re);
    step_nxt.in_y.im = round_data(in_data_r.im);
    step_nxt.in_impulse = impulse_h[slot_r];
    step_nxt.in_exp = exp_h[slot_r];
    step_nxt.has_col = (phase_r == 2'd1);
    step_nxt.col_present = (phase_r == 2'd1) && coherent_r[3];
    step_nxt.col_age = col_age;
    step_nxt.col_bank_last = slot_last[2];
    step_nxt.col_shift_last = (EXP_W + 1)'(exp_h[slot_last]) - (EXP_W + 1)'(exp_h[slot_d]);
    step_nxt.col_shift_prev = (EXP_W + 1)'(exp_h[slot_prev]) - (EXP_W + 1)'(exp_h[slot_d]);
    step_nxt.col_impulse_last = impulse_h[slot_last];
    step_nxt.col_impulse_prev = impulse_h[slot_prev];
    step_nxt.has_out = out_in_range;
    step_nxt.out_phase = out_phase;
    step_nxt.out_segment = out_segment;
    step_nxt.out_layer = (32'(out_segment) < unsigned'(SEGMENTS)) ?
        layer_h[slot_d[1:0]][SEG_IDX_W'(out_segment)] : LAYER_NULL;
    step_nxt.out_whole = (first_h[slot_d[1:0]] == '0) || (out_segment == '0);
    step_nxt.out_valid = valid_h[slot_d[1:0]] && (fill_r == 3'd7);
    step_nxt.out_impulse = impulse_h[slot_d];
    step_nxt.out_frame = frame_h[slot_d[1:0]];
    step_nxt.out_symbol = symbol_h[slot_d[1:0]];
    step_nxt.out_epoch = epoch_h[slot_d[1:0]];
    step_nxt.out_exp = exp_h[slot_d];
  end

  // data delay, one bank per symbol
  logic [3:0] data_ce;
  logic [3:0] data_we;
  logic [DATA_AW-1:0] data_addr[4];
  logic [WORD_W-1:0] data_wdata;
  logic [WORD_W-1:0] data_rdata[4];
  logic [DATA_AW-1:0] write_addr;
  logic [DATA_AW-1:0] read_addr;

  // the small build keeps only the offset bits below its depth
  /* verilator lint_off UNUSEDSIGNAL */
  logic [12:0] write_offset;
  logic [12:0] read_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  assign write_offset = step_r[12:0] - addr_base;
  assign read_offset = unsigned'(out_carrier[12:0]) - addr_base;
  assign write_addr = write_offset[DATA_AW-1:0];
  assign read_addr = read_offset[DATA_AW-1:0];
  assign data_wdata = {step_nxt.in_data, step_nxt.in_y};

  for (genvar bank = 0; bank < 4; bank++) begin : g_data
    assign data_we[bank] = step && (state_r == ST_RUN) && (slot_r[1:0] == 2'(unsigned'(bank)));
    assign data_ce[bank] = data_we[bank] || (step && out_in_range && (slot_d[1:0] == 2'(unsigned'(bank))));
    assign data_addr[bank] = data_we[bank] ? write_addr : read_addr;

    zk_spram #(
        .DEPTH(DATA_DEPTH),
        .WIDTH(WORD_W)
    ) u_data (
        .i_clk  (i_clk),
        .i_ce   (data_ce[bank]),
        .i_we   (data_we[bank]),
        .i_addr (data_addr[bank]),
        .i_wdata(data_wdata),
        .o_rdata(data_rdata[bank]),
        .i_sleep(1'b0)
    );
  end

  // pilot columns, bank by bit 2 of the symbol slot
  logic [1:0] col_ce;
  logic [1:0] col_we;
  logic [COL_AW-1:0] col_addr;
  logic [2*P_W-1:0] col_wdata;
  logic [2*P_W-1:0] col_rdata[2];

  assign col_addr = COL_AW'(pilot_write ? column_r - col_base : read_column - col_base);
  assign col_wdata = {round_pilot(in_data_r.re), round_pilot(in_data_r.im)};

  for (genvar bank = 0; bank < 2; bank++) begin : g_column
    assign col_we[bank] = step && pilot_write && (slot_r[2] == 1'(unsigned'(bank)));
    assign col_ce[bank] = col_we[bank] || (step && step_nxt.col_present);

    zk_spram #(
        .DEPTH(COL_DEPTH),
        .WIDTH(2 * P_W)
    ) u_column (
        .i_clk  (i_clk),
        .i_ce   (col_ce[bank]),
        .i_we   (col_we[bank]),
        .i_addr (col_addr),
        .i_wdata(col_wdata),
        .o_rdata(col_rdata[bank]),
        .i_sleep(1'b0)
    );
  end

  // token stages
  logic valid_r[STAGES];
  step_t step_q[STAGES];
  logic [1:0] read_bank_r;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) valid_r[stage] <= 1'b0;
    end else begin
      valid_r[0] <= step;
      for (int stage = 1; stage < STAGES; stage++) valid_r[stage] <= valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      step_q[0] <= step_nxt;
      read_bank_r <= slot_d[1:0];
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_r[stage-1]) step_q[stage] <= step_q[stage-1];
    end
  end

  // stage 1: registered RAM outputs
  logic [WORD_W-1:0] word_r;
  logic signed [P_W-1:0] last_re_r;
  logic signed [P_W-1:0] last_im_r;
  logic signed [P_W-1:0] prev_re_r;
  logic signed [P_W-1:0] prev_im_r;
  logic [2*P_W-1:0] pilot_last;
  logic [2*P_W-1:0] pilot_prev;
  assign pilot_last = step_q[0].col_bank_last ? col_rdata[1] : col_rdata[0];
  assign pilot_prev = step_q[0].col_bank_last ? col_rdata[0] : col_rdata[1];

  always_ff @(posedge i_clk) begin
    if (valid_r[0] && step_q[0].has_out) word_r <= data_rdata[read_bank_r];
    if (valid_r[0] && step_q[0].col_present) begin
      last_re_r <= $signed(pilot_last[2*P_W-1-:P_W]);
      last_im_r <= $signed(pilot_last[P_W-1:0]);
      prev_re_r <= $signed(pilot_prev[2*P_W-1-:P_W]);
      prev_im_r <= $signed(pilot_prev[P_W-1:0]);
    end
  end

  // stage 2: exponent alignment
  function automatic logic signed [A_W-1:0] align(input logic signed [P_W-1:0] value,
                                                  input logic signed [EXP_W:0] shift);
    logic signed [A_W-1:0] wide;
    wide = A_W'(value);
    if (shift >= 2) return wide <<< 2;
    if (shift >= 0) return wide <<< shift;
    if (shift <= -15) return wide >>> (A_W - 1);
    return wide >>> (-shift);
  endfunction

  logic signed [A_W-1:0] a_last_re_r;
  logic signed [A_W-1:0] a_last_im_r;
  logic signed [A_W-1:0] a_prev_re_r;
  logic signed [A_W-1:0] a_prev_im_r;
  logic [2:0] weight_last_r;
  logic [2:0] weight_prev_r;
  logic [2:0] weight_last;
  logic [2:0] weight_prev;

  always_comb begin
    weight_last = 3'd1 + 3'(step_q[1].col_age);
    weight_prev = 3'd3 - 3'(step_q[1].col_age);
    if (step_q[1].col_impulse_last && !step_q[1].col_impulse_prev) begin
      weight_last = 3'd0;
      weight_prev = 3'd4;
    end else if (step_q[1].col_impulse_prev && !step_q[1].col_impulse_last) begin
      weight_last = 3'd4;
      weight_prev = 3'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1] && step_q[1].col_present) begin
      a_last_re_r <= align(last_re_r, step_q[1].col_shift_last);
      a_last_im_r <= align(last_im_r, step_q[1].col_shift_last);
      a_prev_re_r <= align(prev_re_r, step_q[1].col_shift_prev);
      a_prev_im_r <= align(prev_im_r, step_q[1].col_shift_prev);
      weight_last_r <= weight_last;
      weight_prev_r <= weight_prev;
    end
  end

  // stage 3: weighted pilots, stage 4: their sum
  function automatic logic signed [T_W-1:0] weigh(input logic signed [A_W-1:0] value,
                                                  input logic [2:0] weight);
    logic signed [T_W-1:0] wide;
    wide = T_W'(value);
    case (weight)
      3'd1: return wide;
      3'd2: return wide <<< 1;
      3'd3: return wide + (wide <<< 1);
      3'd4: return wide <<< 2;
      default: return '0;
    endcase
  endfunction

  zk_chest_t_t term_last_r;
  zk_chest_t_t term_prev_r;
  zk_chest_t_t column_t_r;
  always_ff @(posedge i_clk) begin
    if (valid_r[2] && step_q[2].col_present) begin
      term_last_r.re <= weigh(a_last_re_r, weight_last_r);
      term_last_r.im <= weigh(a_last_im_r, weight_last_r);
      term_prev_r.re <= weigh(a_prev_re_r, weight_prev_r);
      term_prev_r.im <= weigh(a_prev_im_r, weight_prev_r);
    end
    if (valid_r[3] && step_q[3].col_present) begin
      column_t_r.re <= term_last_r.re + term_prev_r.re;
      column_t_r.im <= term_last_r.im + term_prev_r.im;
    end
  end

  // stage 4: column window, updated and used by the same token
  zk_chest_t_t window_r[TAPS];
  logic [TAPS-1:0] present_r;
  zk_chest_t_t window_nxt[TAPS];
  logic [TAPS-1:0] present_nxt;
  logic window_update;

  always_comb begin
    window_nxt  = window_r;
    present_nxt = step_q[4].first ? '0 : present_r;
    if (step_q[4].has_col) begin
      for (int tap = 0; tap < TAPS - 1; tap++) window_nxt[tap] = window_r[tap+1];
      window_nxt[TAPS-1] = column_t_r;
      present_nxt = {step_q[4].col_present, present_nxt[TAPS-1:1]};
    end
  end

  assign window_update = valid_r[4] && (step_q[4].has_col || step_q[4].first);

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      present_r <= '0;
    end else if (window_update) begin
      present_r <= present_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_update) window_r <= window_nxt;
  end

  // filter variant
  logic [1:0] variant;
  logic [3:0] tap_row;
  always_comb begin
    if (present_nxt == '1) variant = 2'd0;
    else if (present_nxt[3] && present_nxt[4]) variant = 2'd1;
    else if (present_nxt[2]) variant = 2'd2;
    else variant = 2'd3;
  end
  assign tap_row = 4'(variant) * 4'd3 + 4'(step_q[4].out_phase);

  logic signed [TAP_W-1:0] taps[TAPS];
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) taps[tap] = FILTER_TAPS[tap_row][tap];
  end

  // data word follows the token to the window stage
  logic [WORD_W-1:0] word_q[3];
  logic [WORD_W-1:0] word_r_q4;
  always_ff @(posedge i_clk) begin
    if (valid_r[1]) word_q[0] <= word_r;
    if (valid_r[2]) word_q[1] <= word_q[0];
    if (valid_r[3]) word_q[2] <= word_q[1];
  end
  assign word_r_q4 = word_q[2];

  // output bookkeeping in token order
  zk_mod_e out_mod;
  logic out_coherent;
  logic out_cell;
  logic sym_pending_r;
  zk_segment_t rank_segment_r;
  logic [8:0] rank_r;
  logic [8:0] rank;
  logic [12:0] cell_index;

  assign out_mod = (step_q[4].out_layer == LAYER_NULL) ? MOD_NONE :
      i_param_sets[step_q[4].out_epoch[0]].layer[step_q[4].out_layer].modulation;
  assign out_coherent = (out_mod == MOD_QPSK) || (out_mod == MOD_16QAM) || (out_mod == MOD_64QAM);
  assign out_cell = valid_r[4] && step_q[4].has_out && step_q[4].out_whole && word_r_q4[WORD_W-1];
  assign rank = (sym_pending_r || rank_segment_r != step_q[4].out_segment) ? '0 : rank_r + 1'b1;
  assign cell_index = ((13'(step_q[4].out_segment) * 13'd96) << mode_shift) + 13'(rank);


  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      sym_pending_r <= 1'b0;
      rank_r <= '0;
      rank_segment_r <= '0;
    end else if (valid_r[4]) begin
      if (step_q[4].first) sym_pending_r <= 1'b1;
      if (out_cell) begin
        sym_pending_r <= 1'b0;
        rank_r <= rank;
        rank_segment_r <= step_q[4].out_segment;
      end
    end
  end

  // differential segments: power per segment and its use
  logic [SUM_W-1:0] power_r;
  logic [SUM_W-1:0] acc_r;
  zk_segment_t acc_segment_r;
  logic acc_active_r;
  logic acc_impulse_r;
  logic signed [EXP_W-1:0] acc_exp_r;
  logic [SUM_W-1:0] seg_sum_r[SEGMENTS];
  logic signed [EXP_W-1:0] seg_exp_r[SEGMENTS];
  logic [SUM_W-1:0] use_sum_r;
  logic signed [EXP_W-1:0] use_exp_r;
  zk_segment_t use_segment_r;
  logic use_loaded_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[0] && step_q[0].has_in) begin
      power_r <= step_q[0].in_data ? SUM_W'(unsigned'(32'(step_q[0].in_y.re) * 32'(step_q[0].in_y.re)
          + 32'(step_q[0].in_y.im) * 32'(step_q[0].in_y.im))) : '0;
    end
  end

  logic acc_restart;
  logic [SUM_W-1:0] acc_sum;
  assign acc_restart = step_q[1].first || !acc_active_r || (step_q[1].in_segment != acc_segment_r);
  assign acc_sum = (acc_restart ? '0 : acc_r) + power_r;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      acc_active_r <= 1'b0;
      use_loaded_r <= 1'b0;
    end else begin
      if (valid_r[1] && step_q[1].has_in) acc_active_r <= !step_q[1].in_last;
      if (valid_r[4] && step_q[4].first) use_loaded_r <= 1'b0;
      else if (out_cell) use_loaded_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1] && step_q[1].has_in) begin
      acc_r <= acc_sum;
      acc_segment_r <= step_q[1].in_segment;
      acc_impulse_r <= step_q[1].in_impulse;
      acc_exp_r <= step_q[1].in_exp;
      // a finished segment is committed when the next one starts
      if (acc_restart && acc_active_r && !acc_impulse_r && 32'(acc_segment_r) < unsigned'(SEGMENTS)) begin
        seg_sum_r[SEG_IDX_W'(acc_segment_r)] <= acc_r;
        seg_exp_r[SEG_IDX_W'(acc_segment_r)] <= acc_exp_r;
      end
      if (step_q[1].in_last && !step_q[1].in_impulse && 32'(step_q[1].in_segment) < unsigned'(SEGMENTS)) begin
        seg_sum_r[SEG_IDX_W'(step_q[1].in_segment)] <= acc_sum;
        seg_exp_r[SEG_IDX_W'(step_q[1].in_segment)] <= step_q[1].in_exp;
      end
    end
  end

  // the power is latched at the first cell of each output segment
  logic use_load;
  assign use_load = out_cell && (!use_loaded_r || use_segment_r != step_q[4].out_segment);
  always_ff @(posedge i_clk) begin
    if (use_load && 32'(step_q[4].out_segment) < unsigned'(SEGMENTS)) begin
      use_sum_r <= seg_sum_r[SEG_IDX_W'(step_q[4].out_segment)];
      use_exp_r <= seg_exp_r[SEG_IDX_W'(step_q[4].out_segment)];
    end
    if (use_load) use_segment_r <= step_q[4].out_segment;
  end

  // the latched power is valid one token later, so the shift is formed from the mux
  logic [SUM_W-1:0] dq_sum;
  logic signed [EXP_W-1:0] dq_exp;
  assign dq_sum = (use_load && 32'(step_q[4].out_segment) < unsigned'(SEGMENTS)) ?
      seg_sum_r[SEG_IDX_W'(step_q[4].out_segment)] : use_sum_r;
  assign dq_exp = (use_load && 32'(step_q[4].out_segment) < unsigned'(SEGMENTS)) ?
      seg_exp_r[SEG_IDX_W'(step_q[4].out_segment)] : use_exp_r;

  logic signed [10:0] dq_exp_diff;
  logic signed [10:0] dq_h;
  logic signed [10:0] dq_t;
  logic [5:0] dq_shift;
  assign dq_exp_diff = 11'(dq_exp) - 11'(step_q[4].out_exp);
  assign dq_h = $signed(11'(msb_index(32'(dq_sum)))) + (dq_exp_diff <<< 1) - $signed(11'(mode_shift)) - 11'sd6;
  assign dq_t = (dq_h >>> 1) - 11'sd6;
  assign dq_shift = (dq_t > 11'sd10) ? 6'd10 : (dq_t < -11'sd7) ? 6'b111001 : 6'(unsigned'(dq_t));

  // equalizer input
  zk_chest_meta_t meta;
  zk_chest_y_t eq_y;
  always_comb begin
    meta = '0;
    meta.out = out_cell;
    meta.coherent = out_coherent;
    meta.erase = step_q[4].out_impulse || !step_q[4].out_valid;
    meta.modulation = out_mod;
    meta.dq_shift = (dq_sum == '0) ? 6'd31 : dq_shift;
    meta.tag.symbol_start = sym_pending_r;
    meta.tag.frame_start = sym_pending_r && step_q[4].out_frame;
    meta.tag.symbol = step_q[4].out_symbol;
    meta.tag.carrier = cell_index;
    meta.tag.segment = step_q[4].out_segment;
    meta.tag.kind = KIND_DATA;
    meta.tag.layer = step_q[4].out_layer;
    meta.tag.epoch = step_q[4].out_epoch;
    meta.tag.impulse = step_q[4].out_impulse;
    meta.tag.valid = step_q[4].out_valid;
  end
  assign eq_y = word_r_q4[2*Y_W-1:0];

  logic eq_valid;
  zk_cell_t eq_cell;
  // the arithmetic fields of the metadata end in the equalizer
  /* verilator lint_off UNUSEDSIGNAL */
  zk_chest_meta_t eq_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  zk_chest_equalize u_equalize (
      .i_clk    (i_clk),
      .i_rst_n  (dp_rst_n),
      .i_valid  (valid_r[4]),
      .i_columns(window_nxt),
      .i_taps   (taps),
      .i_y      (eq_y),
      .i_meta   (meta),
      .o_valid  (eq_valid),
      .o_cell   (eq_cell),
      .o_meta   (eq_meta)
  );

  // tokens in flight, counted for the FIFO credit
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(step) - INFLIGHT_W'(eq_valid);
    end
  end

  // output FIFO
  logic push;
  logic pop;
  logic [FIFO_AW-1:0] wr_ptr_r;
  logic [FIFO_AW-1:0] rd_ptr_r;
  zk_cell_t fifo_cell_r[FIFO_DEPTH];
  zk_tag_t fifo_tag_r[FIFO_DEPTH];

  assign push = eq_valid && eq_meta.out;
  assign pop = o_cell_valid && i_cell_ready;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      fifo_count_r <= '0;
    end else begin
      if (push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      fifo_count_r <= fifo_count_r + (FIFO_AW + 1)'(push) - (FIFO_AW + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      fifo_cell_r[wr_ptr_r] <= eq_cell;
      fifo_tag_r[wr_ptr_r]  <= eq_meta.tag;
    end
  end

  assign o_cell_valid = dp_rst_n && (fifo_count_r != '0);
  assign o_cell_data = fifo_cell_r[rd_ptr_r];
  assign o_cell_tag = fifo_tag_r[rd_ptr_r];

  // MER of coherent cells
  zk_chest_mer u_mer (
      .i_clk       (i_clk),
      .i_rst_n     (dp_rst_n),
      .i_valid     (push && eq_meta.coherent && eq_cell.csi != '0 && eq_meta.tag.valid),
      .i_cell_i    (eq_cell.i),
      .i_cell_q    (eq_cell.q),
      .i_modulation(eq_meta.modulation),
      .i_layer     (eq_meta.tag.layer),
      .o_mer       (o_mer)
  );

  // profile interface idle
  assign o_job_valid = 1'b0;
  assign o_job_data = '0;
  assign o_prof_ready = 1'b1;
  assign o_path_valid = 1'b0;
  assign o_first_path = '0;
  assign o_last_path = '0;

  assign o_busy = (state_r != ST_IDLE) || (inflight_r != '0) || (fifo_count_r != '0);

`ifndef SYNTHESIS
  a_fifo_bound :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) 32'(fifo_count_r) <= unsigned'(FIFO_DEPTH));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) push |-> (32'(fifo_count_r) != unsigned'(FIFO_DEPTH) || pop));
  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(o_cell_data) && $stable(o_cell_tag));
  a_carrier_order :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      step && state_r == ST_RUN |-> in_tag_r.carrier == step_r[12:0]);
  a_start_only_first :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      step && state_r == ST_RUN |-> in_tag_r.symbol_start == (step_r[12:0] == sym_first_r));
  a_sp_position :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      step && state_r == ST_RUN && in_tag_r.kind == KIND_SP |-> pilot_write);
  a_bank_apart :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) !(|(col_we) && step_nxt.col_present && step));
  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) 32'(inflight_r) <= unsigned'(STAGES + EQ_STAGES + 1));
`endif

endmodule

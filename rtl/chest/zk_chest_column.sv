module zk_chest_column
  import zk_pkg::*;
  import zk_chest_pkg::*;
#(
    parameter  bit SMALL     = zk_build_pkg::SMALL_BUILD,
    localparam int COL_DEPTH = SMALL ? COL_DEPTH_SMALL : COL_DEPTH_LARGE,
    localparam int COL_AW    = $clog2(COL_DEPTH),
    localparam int STAGES    = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    input logic        [       1:0] i_col_we,
    input logic                     i_col_re,
    input logic        [COL_AW-1:0] i_col_addr,
    input zk_chest_p_t              i_col_wdata,

    // stages 0 to 4 of the column part of the one token between them
    input logic          i_valid[STAGES],
    // the capture fields are read by the profile engine
    /* verilator lint_off UNUSEDSIGNAL */
    input zk_chest_col_t i_token,
    /* verilator lint_on UNUSEDSIGNAL */

    // window and filter choice of the token that left stage 4
    output zk_chest_t_t               o_window     [TAPS],
    output logic        [SHIFT_W-1:0] o_tap_shift,
    output logic        [        1:0] o_tap_variant,
    output logic        [        1:0] o_tap_phase,

    // time-interpolated column of the token in stage 4
    output zk_chest_t_t o_column
);

  // pilot columns, two banks
  logic [2*P_W-1:0] col_rdata[2];
  zk_chest_p_t pilot_last;
  zk_chest_p_t pilot_prev;

  for (genvar bank = 0; bank < 2; bank++) begin : g_column
    zk_spram #(
        .DEPTH(COL_DEPTH),
        .WIDTH(2 * P_W)
    ) u_column (
        .i_clk  (i_clk),
        .i_test_mode(i_test_mode),
        .i_ce   (i_col_we[bank] || i_col_re),
        .i_we   (i_col_we[bank]),
        .i_addr (i_col_addr),
        .i_wdata(i_col_wdata),
        .o_rdata(col_rdata[bank]),
        .i_sleep(1'b0)
    );
  end

  // stage 1: registered RAM outputs
  logic signed [P_W-1:0] last_re_r;
  logic signed [P_W-1:0] last_im_r;
  logic signed [P_W-1:0] prev_re_r;
  logic signed [P_W-1:0] prev_im_r;
  assign pilot_last = zk_chest_p_t'(i_token.bank_last ? col_rdata[1] : col_rdata[0]);
  assign pilot_prev = zk_chest_p_t'(i_token.bank_last ? col_rdata[0] : col_rdata[1]);

  always_ff @(posedge i_clk) begin
    if (i_valid[0] && i_token.present) begin
      last_re_r <= pilot_last.re;
      last_im_r <= pilot_last.im;
      prev_re_r <= pilot_prev.re;
      prev_im_r <= pilot_prev.im;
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
    weight_last = 3'd1 + 3'(i_token.age);
    weight_prev = 3'd3 - 3'(i_token.age);
    if (i_token.impulse_last && !i_token.impulse_prev) begin
      weight_last = 3'd0;
      weight_prev = 3'd4;
    end else if (i_token.impulse_prev && !i_token.impulse_last) begin
      weight_last = 3'd4;
      weight_prev = 3'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid[1] && i_token.present) begin
      a_last_re_r   <= align(last_re_r, i_token.shift_last);
      a_last_im_r   <= align(last_im_r, i_token.shift_last);
      a_prev_re_r   <= align(prev_re_r, i_token.shift_prev);
      a_prev_im_r   <= align(prev_im_r, i_token.shift_prev);
      weight_last_r <= weight_last;
      weight_prev_r <= weight_prev;
    end
  end

  // stage 3: weighted pilots, stage 4: their sum
  function automatic logic signed [T_W-1:0] weigh(input logic signed [A_W-1:0] value,
                                                  input logic [2:0] weight);
    logic signed [T_W-1:0] wide;
    logic signed [T_W-1:0] weighted;
    wide = T_W'(value);
    case (weight)
      3'd1: weighted = wide;
      3'd2: weighted = wide <<< 1;
      3'd3: weighted = wide + (wide <<< 1);
      3'd4: weighted = wide <<< 2;
      default: weighted = '0;
    endcase
    return weighted;
  endfunction

  zk_chest_t_t term_last_r;
  zk_chest_t_t term_prev_r;
  zk_chest_t_t column_t_r;
  always_ff @(posedge i_clk) begin
    if (i_valid[2] && i_token.present) begin
      term_last_r.re <= weigh(a_last_re_r, weight_last_r);
      term_last_r.im <= weigh(a_last_im_r, weight_last_r);
      term_prev_r.re <= weigh(a_prev_re_r, weight_prev_r);
      term_prev_r.im <= weigh(a_prev_im_r, weight_prev_r);
    end
    if (i_valid[3] && i_token.present) begin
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
    present_nxt = i_token.first ? '0 : present_r;
    if (i_token.has_col) begin
      for (int tap = 0; tap < TAPS - 1; tap++) window_nxt[tap] = window_r[tap+1];
      // column_t_r keeps the last present column, so an absent one enters as zero
      window_nxt[TAPS-1] = i_token.present ? column_t_r : '0;
      present_nxt = {i_token.present, present_nxt[TAPS-1:1]};
    end
  end

  assign window_update = i_valid[4] && (i_token.has_col || i_token.first);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
    end else if (window_update) begin
      present_r <= present_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_update) window_r <= window_nxt;
  end

  // filter variant, whose taps never fall on an absent column except the centre tap of 3
  logic [1:0] variant;
  always_comb begin
    if (present_nxt == '1) variant = 2'd0;
    else if (present_nxt[3] && present_nxt[4]) variant = 2'd1;
    else if (present_nxt[2] && present_nxt[3]) variant = 2'd2;
    else variant = 2'd3;
  end

  logic [SHIFT_W-1:0] tap_shift_r;
  logic [1:0] tap_variant_r;
  logic [1:0] tap_phase_r;
  always_ff @(posedge i_clk) begin
    if (i_valid[4]) begin
      tap_shift_r   <= i_token.shift;
      tap_variant_r <= variant;
      tap_phase_r   <= i_token.out_phase;
    end
  end

  // the filter reads the window and its choice over the STEP_CLOCKS clocks that follow, and
  // the next token changes them only at the edge after the last of those clocks
  assign o_window      = window_r;
  assign o_tap_shift   = tap_shift_r;
  assign o_tap_variant = tap_variant_r;
  assign o_tap_phase   = tap_phase_r;
  assign o_column      = column_t_r;

endmodule

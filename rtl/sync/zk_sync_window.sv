module zk_sync_window
  import zk_pkg::*;
  import zk_sync_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_lock,
    input  logic        [         3:0] i_n_log2,
    input  logic        [         3:0] i_g_log2,
    input  logic        [PERIOD_W-1:0] i_period,
    input  logic        [PERIOD_W-1:0] i_timing,
    input  logic                       i_valid,
    input  logic        [PERIOD_W-1:0] i_position,
    input  zk_sample_t                 i_sample,
    input  logic                       i_impulse,
    input  logic        [         3:0] i_margin,
    input  logic                       i_path_valid,
    input  logic signed [  PATH_W-1:0] i_first_path,
    input  logic signed [  PATH_W-1:0] i_last_path,
    input  logic                       i_path_narrow,
    output logic                       o_td_valid,
    output zk_sample_t                 o_td_data,
    output zk_td_tag_t                 o_td_tag,
    output logic                       o_busy
);

  localparam int MOVE_W = PATH_W + 2;
  localparam int COUNT_W = PERIOD_W;
  localparam int SETTLE_W = $clog2(SETTLE_REPORTS);
  localparam logic signed [MOVE_W-1:0] BIAS_LIMIT = MOVE_W'(1 << PATH_W);

  logic [PERIOD_W-1:0] guard;
  logic [PERIOD_W-1:0] advance;
  logic [PERIOD_W-1:0] nominal;
  logic signed [MOVE_W-1:0] guard_s;
  logic signed [MOVE_W-1:0] advance_s;
  logic signed [MOVE_W-1:0] nominal_s;
  logic signed [MOVE_W-1:0] margin_s;
  logic signed [MOVE_W-1:0] target_r;
  logic signed [MOVE_W-1:0] offset_r;
  logic signed [MOVE_W-1:0] offset_now;
  logic signed [MOVE_W-1:0] move_r;
  logic signed [MOVE_W-1:0] move_now;
  logic [PERIOD_W+1:0] start_sum;
  logic [PERIOD_W-1:0] start_pos;
  logic guard_start;
  logic window_start;
  logic [COUNT_W-1:0] count_r;
  logic in_window;
  logic held_r;

  logic path_r;
  logic narrow_r;
  logic width_seen_r;
  logic width_narrow_r;
  logic [SETTLE_W-1:0] settle_r;
  logic width_change;
  logic rebase;
  logic signed [MOVE_W-1:0] bias_r;
  logic signed [MOVE_W-1:0] early_r;
  logic signed [MOVE_W-1:0] late_r;
  logic want_valid_r;
  logic signed [MOVE_W-1:0] want_r;
  logic signed [MOVE_W-1:0] want;
  logic signed [MOVE_W-1:0] change;

  assign guard = PERIOD_W'(1'b1) << i_g_log2;
  assign advance = guard >> 3;
  assign nominal = guard - advance;
  assign guard_s = $signed(guard);
  assign advance_s = $signed(advance);
  assign nominal_s = $signed(nominal);
  assign margin_s = $signed(MOVE_W'(i_margin));

  // path report to target offset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_lock) begin
      path_r       <= 1'b0;
      want_valid_r <= 1'b0;
    end else begin
      path_r       <= i_path_valid;
      want_valid_r <= path_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_path_valid) begin
      early_r  <= MOVE_W'(i_first_path) - advance_s + bias_r;
      late_r   <= MOVE_W'(i_last_path) - guard_s + bias_r;
      narrow_r <= i_path_narrow;
    end
  end

  always_comb begin
    want = (late_r > early_r) ? late_r : early_r;
    if (want < -nominal_s) begin
      want = -nominal_s;
    end else if (want > advance_s) begin
      want = advance_s;
    end
  end

  always_ff @(posedge i_clk) begin
    if (path_r) begin
      want_r <= want;
    end
  end

  assign change = want_r - target_r;

  // the first reports of the other profile width set a new reference and move nothing
  assign width_change = width_seen_r && (narrow_r != width_narrow_r);
  assign rebase = width_change || (settle_r != '0);

  // window start on the period grid
  assign guard_start = (i_position == i_timing);
  assign offset_now = guard_start ? target_r : offset_r;
  assign move_now = guard_start ? target_r - offset_r : move_r;
  assign start_sum = (PERIOD_W + 2)'(i_timing) + (PERIOD_W + 2)'(nominal) + $unsigned(
      (PERIOD_W + 2)'(offset_now)
  );
  assign start_pos = (start_sum >= (PERIOD_W + 2)'(i_period)) ?
      PERIOD_W'(start_sum - (PERIOD_W + 2)'(i_period)) : PERIOD_W'(start_sum);
  assign window_start = (i_position == start_pos);
  assign in_window = window_start || (count_r < (COUNT_W'(1'b1) << i_n_log2) && count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_lock) begin
      target_r       <= '0;
      bias_r         <= '0;
      width_seen_r   <= 1'b0;
      width_narrow_r <= 1'b0;
      settle_r       <= '0;
      offset_r       <= '0;
      move_r         <= '0;
      count_r        <= '0;
      held_r         <= 1'b0;
    end else begin
      if (want_valid_r) begin
        width_seen_r   <= 1'b1;
        width_narrow_r <= narrow_r;
        if (width_change) begin
          settle_r <= SETTLE_W'(SETTLE_REPORTS - 1);
        end else if (settle_r != '0) begin
          settle_r <= settle_r - 1'b1;
        end
      end
      if (want_valid_r && rebase) begin
        bias_r <= bias_r + target_r - want_r;
      end else if (want_valid_r && (change > margin_s || change < -margin_s)) begin
        target_r <= want_r;
      end
      if (i_valid) begin
        offset_r <= offset_now;
        move_r   <= window_start ? $signed(MOVE_W'(0)) : move_now;
        if (window_start) begin
          count_r <= COUNT_W'(1'b1);
        end else if (count_r != '0 && count_r < (COUNT_W'(1'b1) << i_n_log2)) begin
          count_r <= count_r + COUNT_W'(1'b1);
        end else begin
          count_r <= '0;
        end
        if (window_start) begin
          held_r <= 1'b0;
        end else if (i_impulse && !in_window) begin
          held_r <= 1'b1;
        end
      end
    end
  end

  // output stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_td_valid <= 1'b0;
    end else begin
      o_td_valid <= i_valid && i_lock;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_lock) begin
      o_td_data <= i_sample;
      o_td_tag.symbol_start <= window_start;
      o_td_tag.impulse <= i_impulse || (window_start && held_r);
      o_td_tag.window_move <= window_start ? (SAMPLE_W + 1)'(move_now) : $signed(
          (SAMPLE_W + 1)'(0)
      );
    end
  end

  assign o_busy = path_r || want_valid_r || o_td_valid;

`ifndef SYNTHESIS
  a_window_in_guard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_lock)
      (offset_r >= -nominal_s) && (offset_r <= advance_s));

  // the bias stays within the span of a report and a target, so the sums never wrap
  a_bias_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_lock)
      (bias_r >= -BIAS_LIMIT) && (bias_r <= BIAS_LIMIT));
`endif

endmodule
